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
      set_fingers();
      if (no_pair) used = '{default: 0};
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
        pos = real'(n - sfd_idx - delay[p]) / (1.0 + drift_true);
        k   = longint'($floor(pos));
        tx_sample(k, x_re, x_im);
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
