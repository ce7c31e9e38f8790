// =============================================================================
// rake_frame.sv : MCIDS frame and multipath channel for the RAKE testbench
// =============================================================================

package rake_frame_pkg;

  localparam int MAX_PATHS = 3;
  localparam int FINGER_SLOTS = 16;
  // Preamble-like chips ahead of the header, so no finger starts on silence
  localparam int PRE_SAMPLES = 4096;
  localparam longint IDX_MOD = 64'd1 << 34;
  localparam real PI = 3.14159265358979323846;
  localparam int DATA_POS[12] = '{1, 2, 3, 5, 6, 7, 9, 10, 11, 13, 14, 15};
  // Gaussian low-pass of -3 dB at 250 MHz, in samples of 998.4 MS/s
  localparam real GAUSS_SIGMA = 0.529;
  localparam int PULSE_STEPS = 64;
  localparam real PULSE_LEFT = 4.0;
  localparam real PULSE_RIGHT = 5.0;

  // Abramowitz and Stegun 7.1.26, error below 1.5e-7
  function automatic real erf(real x);
    real t;
    real y;
    real sign;
    sign = (x < 0.0) ? -1.0 : 1.0;
    x    = (x < 0.0) ? -x : x;
    t    = 1.0 / (1.0 + 0.3275911 * x);
    y    = 1.0 - (((((1.061405429 * t - 1.453152027) * t) + 1.421413741) * t - 0.284496736) * t
                  + 0.254829592) * t * $exp(-x * x);
    return sign * y;
  endfunction

  // ---------------------------------------------------------------------------
  // Frame: symbols, chips, channel and timeline
  // ---------------------------------------------------------------------------
  class rake_frame;
    string  name;
    int     blocks;
    longint sfd_idx;
    int     ratio2;
    real    drift_tl;
    real    drift_true;
    real    freq;
    real    phase0;
    real    phase_step;
    int     phase_step_block;
    real    freq_step;
    real    gain_end;
    int     paths;
    int     delay              [   MAX_PATHS];
    real    gain_re            [   MAX_PATHS];
    real    gain_im            [   MAX_PATHS];
    int     extra_fingers;
    bit     no_pair;
    int     frac_start;
    int     frac_sfd;
    int     sfd_shift;
    int     plateau_bin;
    // Fractional delay of every path and a channel that interpolates
    // linearly between DAC samples, as a band-limited front end would
    real    delay_frac;
    bit     smooth;
    // A held DAC sample through the Gaussian low-pass instead, with the taps
    // of all paths summed per bin and the 16 strongest taken, as the
    // estimate gives them. tap_pos is the path's position past bin 256's lag
    // where the taps were measured.
    bit     gauss;
    real    pulse              [          ];
    real    tap_pos;
    // Preamble pairs sent on tl: an estimate of est_pairs pairs (N_cir, none
    // when 0), then up to the SFD pair, sfd_pair pairs after the first. An
    // SFD pair within the estimate stops it. The tracked position of pair n
    // is late by est_bias (1 - n / bias_pairs) samples while the acquisition
    // loop settles.
    int     est_pairs;
    int     sfd_pair;
    real    est_bias;
    int     bias_pairs;
    // Without pairs, a smooth channel's path moves by tap_shift/64 sample
    // from where its taps were measured to the SFD pair
    int     tap_shift;
    // Weak fingers on bins 0 and 1023 as well, 256 samples ahead of the
    // tracked path and 767 behind it
    bit     edge_fingers;
    int     pair_frac          [          ];
    longint pair_time          [          ];
    int     pre_samples;
    real    rms_limit;
    real    max_limit;
    int     q_re               [           ]  [16];
    int     q_im               [           ]  [16];
    int     chip_re            [          ];
    int     chip_im            [          ];
    int     pre_chip           [          ];

    // Timeline, as input sample indices (-1 for never)
    longint t_frame_start;
    longint t_sfd;
    longint t_fingers;
    longint t_tl_abort;
    longint t_cmd_abort;
    int     hdr_after_blocks;
    int     abort_after_blocks;
    int     stop_after_blocks;
    int     reset_after_blocks;
    // No symbol may come from a frame that was never opened or was aborted
    // before its SFD
    bit     silent;
    // Received as an STS frame, which the rake never opens
    bit     sts;

    // Finger set given to the DUT
    int     bin                [FINGER_SLOTS];
    int     tap_re             [FINGER_SLOTS];
    int     tap_im             [FINGER_SLOTS];
    bit     used               [FINGER_SLOTS];

    function new(string name, int blocks, longint sfd_idx);
      this.name               = name;
      this.blocks             = blocks;
      this.sfd_idx            = sfd_idx;
      this.ratio2             = 16;
      this.drift_tl           = 0.0;
      this.freq               = 0.0;
      this.phase0             = 0.0;
      this.phase_step         = 0.0;
      this.phase_step_block   = -1;
      this.freq_step          = 0.0;
      this.gain_end           = 1.0;
      this.paths              = 1;
      this.delay              = '{0, 0, 0};
      this.gain_re            = '{1.0, 0.0, 0.0};
      this.gain_im            = '{0.0, 0.0, 0.0};
      this.extra_fingers      = 0;
      this.no_pair            = 0;
      this.frac_start         = 0;
      this.frac_sfd           = 0;
      this.sfd_shift          = 0;
      this.plateau_bin        = 257;
      this.delay_frac         = 0.0;
      this.smooth             = 0;
      this.gauss              = 0;
      this.tap_pos            = 0.0;
      this.est_pairs          = 0;
      this.sfd_pair           = 0;
      this.est_bias           = 0.0;
      this.bias_pairs         = 1;
      this.tap_shift          = 0;
      this.edge_fingers       = 0;
      this.pre_samples        = PRE_SAMPLES;
      this.rms_limit          = 0.5;
      this.max_limit          = 1.5;
      this.t_frame_start      = sfd_idx - 8000;
      this.t_sfd              = sfd_idx + 700;
      this.t_fingers          = sfd_idx - 2000;
      this.hdr_after_blocks   = 10;
      this.abort_after_blocks = -1;
      this.stop_after_blocks  = -1;
      this.reset_after_blocks = -1;
      this.t_tl_abort         = -1;
      this.t_cmd_abort        = -1;
      this.silent             = 0;
      this.sts                = 0;
    endfunction

    // Random data, fixed pilots, then chip 16j+m = B[j][m] q[m]
    function void build();
      q_re     = new[blocks];
      q_im     = new[blocks];
      chip_re  = new[blocks * 256];
      chip_im  = new[blocks * 256];
      pre_chip = new[pre_samples / 2];
      for (int b = 0; b < blocks; b++) begin
        for (int m = 0; m < 16; m++) begin
          if (m % 4 == 0) begin
            q_re[b][m] = (m % 8 == 0) ? 10 : -10;
            q_im[b][m] = 0;
          end else begin
            q_re[b][m] = $urandom_range(40) - 20;
            q_im[b][m] = $urandom_range(40) - 20;
          end
        end
        for (int j = 0; j < 16; j++) begin
          for (int m = 0; m < 16; m++) begin
            int sign;
            sign = ($countones(j & m) % 2 == 1) ? -1 : 1;
            chip_re[b*256+16*j+m] = sign * q_re[b][m];
            chip_im[b*256+16*j+m] = sign * q_im[b][m];
          end
        end
      end
      foreach (pre_chip[c]) pre_chip[c] = ($urandom_range(1) == 1) ? 10 : -10;
      drift_true = drift_tl - freq / (ratio2 / 2.0);
      if (gauss) build_pulse();
      set_fingers();
      if (no_pair) used = '{default: 0};
      if (est_pairs > 0) set_pairs();
      else if (gauss) set_channel_taps();
      else if (smooth) set_shifted_taps();
      if (edge_fingers) add_edge_fingers();
    endfunction

    function void add_edge_fingers();
      int outer[2];
      outer = '{0, 1023};
      foreach (outer[e]) begin
        for (int f = 0; f < FINGER_SLOTS; f++) begin
          if (!used[f]) begin
            bin[f]    = outer[e];
            tap_re[f] = 300;
            tap_im[f] = -200;
            used[f]   = 1;
            break;
          end
        end
      end
    endfunction

    // Response at t samples after the start of one held DAC sample
    function void build_pulse();
      real scale;
      scale = GAUSS_SIGMA * $sqrt(2.0);
      pulse = new[int'((PULSE_LEFT + PULSE_RIGHT) * PULSE_STEPS) + 2];
      foreach (pulse[i]) begin
        real t;
        t        = real'(i) / PULSE_STEPS - PULSE_LEFT;
        pulse[i] = 0.5 * (erf(t / scale) - erf((t - 1.0) / scale));
      end
    endfunction

    function real sample_pulse(real t);
      real pos;
      int  i;
      pos = (t + PULSE_LEFT) * PULSE_STEPS;
      i   = int'($floor(pos));
      if (i < 0 || i >= pulse.size() - 1) return 0.0;
      return pulse[i] + (pos - real'(i)) * (pulse[i+1] - pulse[i]);
    endfunction

    // Taps of every path at the SFD pair's tracked position, summed per bin,
    // the 16 strongest above 2 % of the peak, with no pair pulses
    function void set_channel_taps();
      longint q;
      real    tap_re_b [40];
      real    tap_im_b [40];
      bit     taken    [40];
      real    peak;
      int     n_used;
      q          = longint'($floor(64.0 * pair_pos(0) + 0.5));
      sfd_shift  = int'((q >>> 6) + 1026 - sfd_idx);
      frac_sfd   = int'(q & 63);
      frac_start = frac_sfd;
      tap_pos    = real'(q) / 64.0 - real'(q >>> 6);
      peak       = 0.0;
      for (int b = 0; b < 40; b++) begin
        tap_re_b[b] = 0.0;
        tap_im_b[b] = 0.0;
        taken[b]    = 0;
        for (int p = 0; p < paths; p++) begin
          real g;
          g = chip_gain(real'(b - 8 - delay[p]) - tap_pos);
          tap_re_b[b] += g * gain_re[p];
          tap_im_b[b] += g * gain_im[p];
        end
        if ($sqrt(tap_re_b[b] ** 2 + tap_im_b[b] ** 2) > peak)
          peak = $sqrt(tap_re_b[b] ** 2 + tap_im_b[b] ** 2);
      end
      for (int f = 0; f < FINGER_SLOTS; f++) used[f] = 0;
      for (n_used = 0; n_used < FINGER_SLOTS; n_used++) begin
        int  best;
        real best_mag;
        best     = -1;
        best_mag = 0.02 * peak;
        for (int b = 0; b < 40; b++) begin
          real mag;
          mag = $sqrt(tap_re_b[b] ** 2 + tap_im_b[b] ** 2);
          if (!taken[b] && mag > best_mag) begin
            best     = b;
            best_mag = mag;
          end
        end
        if (best < 0) break;
        taken[best]    = 1;
        bin[n_used]    = 256 + best - 8;
        tap_re[n_used] = $rtoi(tap_re_b[best] / peak * 16384.0);
        tap_im[n_used] = $rtoi(tap_im_b[best] / peak * 16384.0);
        used[n_used]   = 1;
      end
    endfunction

    // Taps of every path taken at one position, tap_shift/64 sample before
    // the tracked position at the SFD pair, with no pair pulses
    function void set_shifted_taps();
      longint q;
      real    x;
      real    peak;
      int     n_used;
      q          = longint'($floor(64.0 * pair_pos(0) + 0.5));
      sfd_shift  = int'((q >>> 6) + 1026 - sfd_idx);
      frac_sfd   = int'(q & 63);
      frac_start = int'((q - tap_shift) & 63);
      x          = real'(q - tap_shift) / 64.0 - real'(q >>> 6);
      for (int f = 0; f < FINGER_SLOTS; f++) used[f] = 0;
      n_used = 0;
      peak   = 0.0;
      for (int p = 0; p < paths; p++) begin
        real mag;
        mag = $sqrt(gain_re[p] ** 2 + gain_im[p] ** 2);
        if (mag > peak) peak = mag;
      end
      for (int p = 0; p < paths; p++) begin
        for (int b = -2; b <= 3; b++) begin
          real g;
          g = chip_gain(real'(b) - x);
          if (g > 0.02 && n_used < FINGER_SLOTS) begin
            bin[n_used]    = 256 + delay[p] + b;
            tap_re[n_used] = $rtoi(g * gain_re[p] / peak * 16384.0);
            tap_im[n_used] = $rtoi(g * gain_im[p] / peak * 16384.0);
            used[n_used]   = 1;
            n_used++;
          end
        end
      end
    endfunction

    // Chip gain in a received sample p samples after the chip's start, for
    // a channel that interpolates between the two held DAC samples
    function real chip_gain(real p);
      if (gauss) return sample_pulse(p) + sample_pulse(p - 1.0);
      if (!smooth) return (p >= 0.0 && p < 2.0) ? 1.0 : 0.0;
      if (p <= -1.0 || p >= 2.0) return 0.0;
      if (p < 0.0) return 1.0 + p;
      if (p > 1.0) return 2.0 - p;
      return 1.0;
    endfunction

    // True peak position of pair n (the chip start of path 0) and its
    // tracked value in 1/64 sample
    function real pair_pos(int n);
      return real'(sfd_idx) + delay_frac -
             (1026.0 + 2048.0 * real'(sfd_pair - n)) * (1.0 + drift_true);
    endfunction

    function longint tracked(int n);
      real bias;
      bias = (n < bias_pairs) ? est_bias * (1.0 - real'(n) / real'(bias_pairs)) : 0.0;
      return longint'($floor(64.0 * (pair_pos(n) + bias) + 0.5));
    endfunction

    // Pair pulses with their tracked fractions, the SFD reference, and the
    // taps that the channel estimate would measure: the mean over its pairs
    // of the chip gain at each bin, pair n placed with the estimate's bin
    // offset S_n (a step at the first pair of a group when the tracked
    // peak is more than half a sample off the previous pair's placement)
    function void set_pairs();
      longint anchor;
      longint q;
      longint e;
      int     frac0;
      int     offset;
      real    taps   [512];
      real    peak;
      int     n_used;
      int     n_cir;
      int     pairs;
      n_cir = (est_pairs > 64) ? 64 : est_pairs - est_pairs % 2;
      pairs = n_cir;
      if (sfd_pair <= n_cir) pairs = (sfd_pair >= 3) ? 2 * ((sfd_pair - 1) / 2) : sfd_pair;
      pair_frac = new[sfd_pair + 1];
      pair_time = new[sfd_pair + 1];
      foreach (taps[b]) taps[b] = 0.0;
      q      = tracked(0);
      anchor = q >>> 6;
      frac0  = int'(q & 63);
      offset = 0;
      for (int n = 0; n <= sfd_pair; n++) begin
        q            = tracked(n);
        pair_frac[n] = int'(q & 63);
        pair_time[n] = longint'(pair_pos(n)) + 1726;
        if (n >= 2 && n % 2 == 0 && n < pairs) begin
          e = 64 * ((q >>> 6) - (anchor + 2048 * (n - 1) + offset) - 2048) + (q & 63) - frac0;
          if (e > 32) offset++;
          else if (e < -32) offset--;
        end
        if (n < pairs) begin
          for (int b = 0; b < 512; b++) begin
            real p;
            p = real'(anchor + 2048 * n + offset - 256 + b) - pair_pos(n);
            taps[b] += chip_gain(p) / real'(pairs);
          end
        end
      end
      q             = tracked(sfd_pair);
      sfd_shift     = int'((q >>> 6) + 1026 - sfd_idx);
      frac_sfd      = int'(q & 63);
      frac_start    = frac0;
      t_sfd         = pair_time[sfd_pair];
      t_fingers     = pair_time[(sfd_pair<n_cir)?sfd_pair : n_cir] + 900;
      t_frame_start = pair_time[0] - 3000;
      peak          = 0.0;
      foreach (taps[b]) if (taps[b] > peak) peak = taps[b];
      for (int f = 0; f < FINGER_SLOTS; f++) used[f] = 0;
      n_used = 0;
      foreach (taps[b]) begin
        if (taps[b] > 0.02 * peak && n_used < FINGER_SLOTS) begin
          bin[n_used]    = b;
          tap_re[n_used] = $rtoi(taps[b] / peak * 16384.0 * gain_re[0]);
          tap_im[n_used] = $rtoi(taps[b] / peak * 16384.0 * gain_im[0]);
          used[n_used]   = 1;
          n_used++;
        end
      end
    endfunction

    // True taps at bins 257 + delay, the second of the two equal bins that a
    // two-sample chip gives (or the first, 256 + delay, when a case asks),
    // the strongest scaled to 2^14, and any
    // extra fingers on empty bins with small weights
    function void set_fingers();
      real peak;
      int  n;
      peak = 0.0;
      for (int p = 0; p < paths; p++) begin
        real mag;
        mag = $sqrt(gain_re[p] ** 2 + gain_im[p] ** 2);
        if (mag > peak) peak = mag;
      end
      for (int f = 0; f < FINGER_SLOTS; f++) begin
        used[f]   = 0;
        bin[f]    = 0;
        tap_re[f] = 0;
        tap_im[f] = 0;
      end
      for (int p = 0; p < paths; p++) begin
        bin[p]    = plateau_bin + delay[p];
        tap_re[p] = $rtoi(gain_re[p] / peak * 16384.0);
        tap_im[p] = $rtoi(gain_im[p] / peak * 16384.0);
        used[p]   = 1;
      end
      n = paths;
      for (int e = 0; e < extra_fingers; e++) begin
        int candidate;
        bit clash;
        case (e)
          0:       candidate = 0;
          1:       candidate = 1023;
          default: candidate = $urandom_range(1023);
        endcase
        clash = 0;
        for (int f = 0; f < n; f++) begin
          if (bin[f] == candidate) clash = 1;
        end
        if (clash) begin
          e--;
          continue;
        end
        bin[n]    = candidate;
        tap_re[n] = $urandom_range(400) - 200;
        tap_im[n] = $urandom_range(400) - 200;
        used[n]   = 1;
        n++;
      end
    endfunction

    function longint last_idx();
      return sfd_idx + longint'(blocks) * 512 - 1;
    endfunction

    // Transmitted sample k counted from the header's first sample
    function void tx_sample(input longint k, output real re, output real im);
      re = 0.0;
      im = 0.0;
      if (k >= -pre_samples && k < 0) begin
        re = pre_chip[(k+pre_samples)/2];
      end else if (k >= 0 && k < longint'(blocks) * 512) begin
        re = chip_re[k/2];
        im = chip_im[k/2];
      end
    endfunction

    // Received sample n: paths placed by delay and drift, then the carrier
    // with an optional step in phase and frequency, and a gain that moves
    // linearly from 1 at the header's start to gain_end at the frame's end.
    // The frequency step moves the carrier alone, not the sampling.
    function void rx_sample(input longint n, output real re, output real im);
      real acc_re;
      real acc_im;
      real angle;
      real span;
      real scale;
      acc_re = 0.0;
      acc_im = 0.0;
      for (int p = 0; p < paths; p++) begin
        real    pos;
        longint k;
        real    x_re;
        real    x_im;
        pos = (real'(n - sfd_idx - delay[p]) - delay_frac) / (1.0 + drift_true);
        k   = longint'($floor(pos));
        tx_sample(k, x_re, x_im);
        if (gauss) begin
          x_re = 0.0;
          x_im = 0.0;
          for (longint j = k - 3; j <= k + 2; j++) begin
            real g;
            real held_re;
            real held_im;
            g = sample_pulse(pos - real'(j));
            tx_sample(j, held_re, held_im);
            x_re += g * held_re;
            x_im += g * held_im;
          end
        end else if (smooth) begin
          real next_re;
          real next_im;
          real w;
          w = pos - real'(k);
          tx_sample(k + 1, next_re, next_im);
          x_re = (1.0 - w) * x_re + w * next_re;
          x_im = (1.0 - w) * x_im + w * next_im;
        end
        acc_re += gain_re[p] * x_re - gain_im[p] * x_im;
        acc_im += gain_re[p] * x_im + gain_im[p] * x_re;
      end
      angle = phase0 + 2.0 * PI * freq * real'(n - sfd_idx);
      if (phase_step_block >= 0 && n - sfd_idx >= longint'(phase_step_block) * 512) begin
        angle += phase_step;
        angle += 2.0 * PI * freq_step * real'(n - sfd_idx - longint'(phase_step_block) * 512);
      end
      span = real'(n - sfd_idx) / (real'(blocks) * 512.0);
      if (span < 0.0) span = 0.0;
      if (span > 1.0) span = 1.0;
      scale = 1.0 + (gain_end - 1.0) * span;
      re = scale * (acc_re * $cos(angle) - acc_im * $sin(angle));
      im = scale * (acc_re * $sin(angle) + acc_im * $cos(angle));
    endfunction

    function bit active_at(input longint n);
      return (n >= sfd_idx - pre_samples - 1100) && (n <= last_idx() + 1100);
    endfunction
  endclass

endpackage
