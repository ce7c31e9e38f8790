// =============================================================================
// tb_mub_acq.sv : acquisition testbench with front end and channel
// =============================================================================

module tb_mub_acq;

  import mub_pkg::*;

  // ===========================================================================
  // Constants
  // ===========================================================================
  localparam real SAMPLE_RATE = 998.4e6;
  localparam real CARRIER = 7987.2e6;
  localparam real TWO_PI = 6.283185307179586;
  localparam int MAX_FRAMES = 16;
  localparam int HDR_PAIRS = 4;
  localparam int SMP_BUF = 16384;
  localparam int PEAK_TOL_64 = 64;
  localparam int ARM_PAIR = 2;
  localparam int NOISE_ALARMS = 3;
  localparam int NOISE_PAIRS_MAX = 300;
  localparam int DATA_TRACK_PAIRS = 10;
  localparam int CAPTURE_PAIRS = 4;
  localparam real EDGE_WEAK_AMP = 0.5;
  localparam real EDGE_STRONG_AMP = 4.0;
  localparam real EDGE_MID_AMP = 0.6;
  localparam real EDGE_DELAY = 0.81;
  localparam int EDGE_SPAN = 9;
  // Accepted carrier-offset error, 1 ppm of the carrier
  localparam real FREQ_TOL_HZ = 7987.2;

  // ===========================================================================
  // Clock, reset and device time
  // ===========================================================================
  logic                         clk = 1'b0;
  logic                         rst_n;
  logic            [TIME_W-1:0] dev_time;
  longint unsigned              cycle;
  longint unsigned              max_cycles;

  always #1.5024 clk = ~clk;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dev_time <= '0;
    end else begin
      dev_time <= dev_time + TIME_W'(TIME_PER_CLK);
    end
  end

  // ===========================================================================
  // DUT: front end and acquisition
  // ===========================================================================
  mub_cfg_s                             cfg;
  mub_live_s                            live;
  mub_rx_cmd_s                          rx_cmd;
  mub_rxhdr_s                           rxhdr;
  logic         [ LANES-1:0][ADC_W-1:0] adc_re;
  logic         [ LANES-1:0][ADC_W-1:0] adc_im;
  logic         [GAIN_W-1:0]            gain;
  mub_smp_s                             smp;
  mub_fectl_s                           fectl;
  mub_corr_s                            corr;
  mub_tl_s                              tl;
  mub_acq_evt_s                         evt;
  mub_smp_s                             acq_smp;

  mub_fe u_fe (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .i_time  (dev_time),
      .i_cfg   (cfg),
      .i_live  (live),
      .i_rx_cmd(rx_cmd),
      .i_adc_re(adc_re),
      .i_adc_im(adc_im),
      .i_fectl (fectl),
      .i_tl    (tl),
      .o_gain  (gain),
      .o_smp   (smp)
  );

  mub_acq u_acq (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .i_cfg   (cfg),
      .i_live  (live),
      .i_rx_cmd(rx_cmd),
      .i_smp   (acq_smp),
      .i_rxhdr (rxhdr),
      .o_fectl (fectl),
      .o_corr  (corr),
      .o_tl    (tl),
      .o_evt   (evt)
  );

  // ===========================================================================
  // Recorded front-end output
  // ===========================================================================
  // A replay case gives acquisition the recorded samples at the front end's
  // own indices, which restart at 0 after reset as in the recording device.
  logic [2*LANES*FE_W-1:0] replay_words[$];
  bit                      replay_on = 1'b0;
  string                   case_dir;

  // The front end's output before its first known sample after reset is
  // given to acquisition as unknown (FILL_UNKNOWN) or random (FILL_RANDOM)
  localparam int FILL_NONE = 0;
  localparam int FILL_UNKNOWN = 1;
  localparam int FILL_RANDOM = 2;

  int                      fill_mode = FILL_NONE;
  logic                    fe_filling = 1'b1;
  logic [2*LANES*FE_W-1:0] fill_word;

  always @(smp or replay_on or fe_filling or fill_word) begin
    longint clock;
    acq_smp = smp;
    if (fe_filling && fill_mode == FILL_UNKNOWN) begin
      acq_smp.idx = 'x;
      acq_smp.s   = 'x;
    end else if (fe_filling && fill_mode == FILL_RANDOM) begin
      acq_smp.s = fill_word;
    end
    clock   = longint'(smp.idx) / longint'(LANES);
    if (replay_on) begin
      for (int k = 0; k < LANES; k++) begin
        if (clock < longint'(replay_words.size())) begin
          acq_smp.s[k].re = replay_words[clock][(2*LANES-1-2*k)*FE_W+:FE_W];
          acq_smp.s[k].im = replay_words[clock][(2*LANES-2-2*k)*FE_W+:FE_W];
        end else begin
          acq_smp.s[k] = '0;
        end
      end
    end
  end

  // One line per clock, lanes 0 to 2 as re and im in 8-bit hexadecimal
  function automatic void load_replay(string dir);
    int                      file;
    string                   text;
    logic [2*LANES*FE_W-1:0] word;
    file = $fopen({dir, "/fe.hex"}, "r");
    if (file == 0) begin
      fail($sformatf("cannot open %s/fe.hex", dir));
      return;
    end
    while ($fgets(text, file) != 0) begin
      if (text.len() == 0 || text.getc(0) == "#") continue;
      if ($sscanf(text, "%h", word) == 1) replay_words.push_back(word);
    end
    $fclose(file);
    replay_on = 1'b1;
  endfunction

  // ===========================================================================
  // Golay pair from the recursion of the air interface
  // ===========================================================================
  int golay_a[GOLAY_LEN];
  int golay_b[GOLAY_LEN];

  function automatic void build_golay();
    int a[$];
    int b[$];
    int na[$];
    int nb[$];
    int len;
    int delay;
    int weight;
    a   = '{1};
    b   = '{1};
    len = 1;
    for (int t = 0; t < GOLAY_STAGES; t++) begin
      delay  = GOLAY_DELAY[t];
      weight = GOLAY_WEIGHT_NEG[t] ? -1 : 1;
      na.delete();
      nb.delete();
      for (int n = 0; n < len + delay; n++) begin
        int av;
        int bv;
        av = (n < len) ? a[n] : 0;
        bv = (n >= delay && n - delay < len) ? b[n-delay] : 0;
        na.push_back(av + weight * bv);
        nb.push_back(av - weight * bv);
      end
      a   = na;
      b   = nb;
      len = len + delay;
    end
    for (int c = 0; c < GOLAY_LEN; c++) begin
      golay_a[c] = a[c];
      golay_b[c] = b[c];
    end
  endfunction

  // ===========================================================================
  // Frames on the channel
  // ===========================================================================
  // Each frame is a chip sequence held for two samples, delayed by
  // start + delay samples, stretched by (1 + ppm) and turned by the offset.
  typedef struct {
    bit     active;
    longint start;
    real    delay;
    real    ppm;
    real    freq_hz;
    real    amp;
    real    phase;
    int     n_rep;
    int     blank_pair;
    int     chips[];
    int     chips_q[];
  } frame_t;

  frame_t frames      [MAX_FRAMES];
  int     num_frames;
  real    noise_sigma;
  // Chip values of the preamble and of the SFD pairs in a synthetic frame
  int     preamble_chip = 1;
  int     sfd_chip = 1;

  function automatic void add_frame(longint start, real delay, real freq_hz, real amp, int n_rep,
                                    int blank_pair);
    int total;
    int pos;
    frame_t f;
    f.active     = 1'b1;
    f.start      = start;
    f.delay      = delay;
    f.freq_hz    = freq_hz;
    f.ppm        = freq_hz / CARRIER;
    f.amp        = amp;
    f.phase      = TWO_PI * real'($urandom_range(0, 999)) / 1000.0;
    f.n_rep      = n_rep;
    f.blank_pair = blank_pair;
    total        = (n_rep + SFD_PAIRS + HDR_PAIRS) * 2 * GOLAY_LEN;
    f.chips      = new[total];
    pos          = 0;
    for (int k = 0; k < n_rep + SFD_PAIRS; k++) begin
      int sign;
      int alt;
      sign = (k >= n_rep) ? sfd_chip : preamble_chip;
      if (k >= n_rep && SFD_NEG[k-n_rep]) begin
        sign = -sign;
      end
      alt = (k % 2 == 0) ? 1 : -1;
      for (int c = 0; c < GOLAY_LEN; c++) begin
        f.chips[pos] = (k == blank_pair) ? 0 : sign * golay_a[c];
        pos++;
      end
      for (int c = 0; c < GOLAY_LEN; c++) begin
        f.chips[pos] = (k == blank_pair) ? 0 : sign * alt * golay_b[c];
        pos++;
      end
    end
    while (pos < total) begin
      f.chips[pos] = ($urandom_range(0, 1) == 1) ? 1 : -1;
      pos++;
    end
    frames[num_frames] = f;
    num_frames++;
  endfunction

  // Recorded DAC samples of a frame from sample FIRST of DIR/dac.txt on,
  // chips_q holding the quadrature rail. The amplitude refers to a preamble
  // chip, which is sent as 10 DAC steps.
  function automatic void add_recorded_frame(longint start, real freq_hz, real amp, string dir,
                                             int first);
    frame_t f;
    int     file;
    int     re;
    int     im;
    int     line;
    int     values  [$];
    int     values_q[$];
    file = $fopen({dir, "/dac.txt"}, "r");
    if (file == 0) begin
      fail($sformatf("cannot open %s/dac.txt", dir));
      return;
    end
    line = 0;
    while ($fscanf(
        file, "%d %d", re, im
    ) == 2) begin
      if (line >= first) begin
        values.push_back(re);
        values_q.push_back(im);
      end
      line++;
    end
    $fclose(file);
    f.active     = 1'b1;
    f.start      = start;
    f.delay      = 0.0;
    f.freq_hz    = freq_hz;
    f.ppm        = freq_hz / CARRIER;
    f.amp        = amp / 10.0;
    f.phase      = TWO_PI * real'($urandom_range(0, 999)) / 1000.0;
    f.n_rep      = 0;
    f.blank_pair = -1;
    f.chips      = new[values.size()];
    f.chips_q    = new[values.size()];
    foreach (values[i]) begin
      f.chips[i]   = values[i];
      f.chips_q[i] = values_q[i];
    end
    frames[num_frames] = f;
    num_frames++;
  endfunction

  // Transmitted sample at a real sample time, linearly interpolated, on the
  // in-phase or the quadrature rail
  function automatic real tx_sample(int fi, real t, bit quad = 1'b0);
    int  i;
    real mu;
    real s0;
    real s1;
    int  len;
    len = frames[fi].chips.size() * 2;
    if (t < 0.0 || t >= real'(len - 1)) begin
      return 0.0;
    end
    if (quad && frames[fi].chips_q.size() == 0) begin
      return 0.0;
    end
    i  = int'($floor(t));
    mu = t - real'(i);
    // A recorded frame holds samples, not chips
    if (frames[fi].chips_q.size() != 0) begin
      if (i + 1 >= frames[fi].chips.size()) return 0.0;
      s0 = real'(quad ? frames[fi].chips_q[i] : frames[fi].chips[i]);
      s1 = real'(quad ? frames[fi].chips_q[i+1] : frames[fi].chips[i+1]);
    end else begin
      s0 = real'(frames[fi].chips[i/2]);
      s1 = real'(frames[fi].chips[(i+1)/2]);
    end
    return (1.0 - mu) * s0 + mu * s1;
  endfunction

  function automatic real fabs(real value);
    return (value < 0.0) ? -value : value;
  endfunction

  function automatic real gauss();
    real u1;
    real u2;
    u1 = (real'($urandom_range(1, 1000000))) / 1000001.0;
    u2 = (real'($urandom_range(0, 1000000))) / 1000001.0;
    return $sqrt(-2.0 * $ln(u1)) * $cos(TWO_PI * u2);
  endfunction

  function automatic logic [ADC_W-1:0] adc_code(real value);
    int code;
    code = int'($floor(value + 0.5));
    if (code > 31) code = 31;
    if (code < -32) code = -32;
    return ADC_W'(code);
  endfunction

  // Channel output at port sample index n
  task automatic channel(input longint n, output logic [ADC_W-1:0] re, output logic [ADC_W-1:0] im);
    real sum_re;
    real sum_im;
    sum_re = noise_sigma * gauss();
    sum_im = noise_sigma * gauss();
    for (int fi = 0; fi < num_frames; fi++) begin
      real t;
      real x;
      real xq;
      real ph;
      if (!frames[fi].active) continue;
      t  = (real'(n - frames[fi].start) - frames[fi].delay) * (1.0 + frames[fi].ppm);
      x  = tx_sample(fi, t);
      xq = tx_sample(fi, t, 1'b1);
      if (x != 0.0 || xq != 0.0) begin
        ph = frames[fi].phase + TWO_PI * frames[fi].freq_hz * real'(n) / SAMPLE_RATE;
        sum_re += frames[fi].amp * (x * $cos(ph) - xq * $sin(ph));
        sum_im += frames[fi].amp * (x * $sin(ph) + xq * $cos(ph));
      end
    end
    re = adc_code(sum_re);
    im = adc_code(sum_im);
  endtask

  always @(posedge clk) begin
    longint base;
    base = longint'(dev_time[TIME_W-1:TIME_W-SIDX_W]);
    for (int k = 0; k < LANES; k++) begin
      logic [ADC_W-1:0] re;
      logic [ADC_W-1:0] im;
      channel(base + LANES + k, re, im);
      adc_re[k] <= re;
      adc_im[k] <= im;
    end
  end

  // Expected a peak of pair k (earlier plateau sample) and SFD reference
  function automatic real expected_peak(int fi, int k);
    return real'(frames[fi].start) + frames[fi].delay
         + real'(k * PAIR_SAMPLES + 2 * (GOLAY_LEN - 1)) / (1.0 + frames[fi].ppm);
  endfunction

  function automatic real expected_sfd(int fi);
    return real'(frames[fi].start) + frames[fi].delay
         + real'((frames[fi].n_rep + SFD_PAIRS) * PAIR_SAMPLES) / (1.0 + frames[fi].ppm);
  endfunction

  // ===========================================================================
  // Checks
  // ===========================================================================
  int errors;
  int checks;

  function automatic void fail(string msg);
    errors++;
    $error("%0d: %s", cycle, msg);
  endfunction

  function automatic void check(bit ok, string msg);
    checks++;
    if (!ok) fail(msg);
  endfunction

  // Front-end output kept by index for the direct correlation
  logic signed [FE_W-1:0] smp_re_buf      [SMP_BUF];
  logic signed [FE_W-1:0] smp_im_buf      [SMP_BUF];
  longint                 corr_check_from;
  longint                 corr_check_to;
  int                     corr_checked;

  always @(posedge clk) begin
    if (rst_n && smp.valid) begin
      for (int k = 0; k < LANES; k++) begin
        smp_re_buf[(smp.idx+k)%SMP_BUF] = smp.s[k].re;
        smp_im_buf[(smp.idx+k)%SMP_BUF] = smp.s[k].im;
      end
    end
  end

  // Direct 512-tap correlation of the same samples
  always @(posedge clk) begin
    if (rst_n && corr.valid && corr.idx >= corr_check_from && corr.idx < corr_check_to) begin
      for (int k = 0; k < LANES; k++) begin
        longint n;
        int     ca_re;
        int     ca_im;
        int     cb_re;
        int     cb_im;
        n = corr.idx + k;
        ca_re = 0;
        ca_im = 0;
        cb_re = 0;
        cb_im = 0;
        for (int c = 0; c < GOLAY_LEN; c++) begin
          longint m;
          m = n - 2 * (GOLAY_LEN - 1 - c);
          ca_re += golay_a[c] * int'(smp_re_buf[m%SMP_BUF]);
          ca_im += golay_a[c] * int'(smp_im_buf[m%SMP_BUF]);
          cb_re += golay_b[c] * int'(smp_re_buf[m%SMP_BUF]);
          cb_im += golay_b[c] * int'(smp_im_buf[m%SMP_BUF]);
        end
        corr_checked++;
        check(
            ca_re == int'(corr.ca[k].re) && ca_im == int'(corr.ca[k].im)
              && cb_re == int'(corr.cb[k].re) && cb_im == int'(corr.cb[k].im),
            $sformatf(
            "correlation at %0d: got (%0d,%0d)/(%0d,%0d) expected (%0d,%0d)/(%0d,%0d)",
            n,
            corr.ca[k].re,
            corr.ca[k].im,
            corr.cb[k].re,
            corr.cb[k].im,
            ca_re,
            ca_im,
            cb_re,
            cb_im
            ));
      end
    end
  end

  // Timeline record
  int     acquired_count;
  int     sfd_count;
  int     timeout_count;
  int     release_count;
  int     abort_count;
  int     pair_count;
  longint last_sfd_idx;
  real    last_sfd_pos;
  int     last_sfd_pair;
  longint last_acq_cycle;
  int     est_pair;
  bit     hold_seen;
  int     sign_errors;
  int     peak_errors;
  int     frame_under_test;
  real    worst_peak_err;
  real    last_freq_hz;
  longint last_drift;
  int     last_pair_num;
  int     first_pair_k;
  bit     hdr_stop;
  int     arm_after_peak;
  real    echo_delay;
  real    echo_amp;
  longint check_after_cycle;
  bit     track_checked;
  bit     lenient;
  int     track_bad;
  int     track_late;
  int     longest_bad_track;

  always @(posedge clk) begin
    if (rst_n) begin
      if (evt.acquired) begin
        acquired_count++;
        last_acq_cycle = cycle;
        track_checked  = (cycle >= check_after_cycle);
        track_bad      = 0;
        track_late     = 0;
        $display("%0d: acquired", cycle);
      end
      if (evt.sfd_timeout) begin
        timeout_count++;
        // Pairs that a track off the path kept on the frame under test
        if (track_bad > 0 && track_late > longest_bad_track) begin
          longest_bad_track = track_late;
        end
        $display("%0d: sfd time-out", cycle);
      end
      if (tl.abort) begin
        abort_count++;
      end
      if (evt.released) begin
        release_count++;
        $display("%0d: released", cycle);
      end
      if (tl.pair && frame_under_test >= 0 && track_checked) begin
        real exp_pos;
        real got_pos;
        int  k;
        got_pos = real'(tl.peak_idx) + real'(tl.peak_frac) / 64.0;
        k = int'($floor((got_pos - real'(frames[frame_under_test].start)
                        - real'(2 * (GOLAY_LEN - 1))) / real'(PAIR_SAMPLES) + 0.5));
        exp_pos = expected_peak(frame_under_test, k);
        pair_count++;
        last_pair_num = tl.pair_num;
        if (tl.pair_num == 1) begin
          first_pair_k = k;
        end
        $display("%0d: pair %0d k %0d pos %0.3f exp %0.3f freq %0.1f Hz neg %0d b %0d lag %0d",
                 cycle, tl.pair_num, k, got_pos, exp_pos,
                 real'(tl.freq) * SAMPLE_RATE / 4294967296.0, tl.sign_neg, tl.b_neg,
                 longint'(corr.idx) - longint'(tl.peak_idx));
        if (fabs(got_pos - exp_pos) > fabs(worst_peak_err)) begin
          worst_peak_err = got_pos - exp_pos;
        end
        // A lenient test lets a track off the path, or ahead of the frame, run
        // until it ends
        if (k >= 0) begin
          track_late++;
        end
        if (fabs(got_pos - exp_pos) > real'(PEAK_TOL_64) / 64.0 || (lenient && k < 0)) begin
          peak_errors++;
          track_bad++;
          if (!lenient) begin
            fail($sformatf(
                 "pair %0d (k=%0d): peak %0.3f expected %0.3f", tl.pair_num, k, got_pos, exp_pos));
          end
        end
        if (tl.est_start) begin
          est_pair = tl.pair_num;
        end
        check(longint'(corr.idx) < longint'(tl.peak_idx) + 120, $sformatf(
              "pair %0d reported with the correlator at %0d, peak %0d",
              tl.pair_num,
              corr.idx,
              tl.peak_idx
              ));
        // A track past the SFD sits on data, whose signs are not checked
        if (tl.sign_valid && track_bad == 0
            && k < frames[frame_under_test].n_rep + SFD_PAIRS) begin
          bit exp_neg;
          bit exp_b_neg;
          exp_neg   = (k >= frames[frame_under_test].n_rep)
                      && SFD_NEG[k-frames[frame_under_test].n_rep];
          exp_b_neg = (k % 2) == 1;
          checks++;
          if (tl.sign_neg != exp_neg || tl.b_neg != exp_b_neg) begin
            sign_errors++;
            fail($sformatf(
                 "pair %0d (k=%0d): sign %0d b %0d expected %0d %0d",
                 tl.pair_num,
                 k,
                 tl.sign_neg,
                 tl.b_neg,
                 exp_neg,
                 exp_b_neg
                 ));
          end
        end
      end
      if (tl.sfd) begin
        sfd_count++;
        if (frame_under_test >= 0) begin
          check(track_checked && track_bad == 0, $sformatf(
                "SFD on a track with %0d pairs off the path", track_bad));
        end
        last_sfd_idx  = tl.sfd_idx;
        last_sfd_pair = tl.pair_num;
        last_sfd_pos  = real'(tl.sfd_idx) + real'(tl.peak_frac) / 64.0;
        last_freq_hz  = real'(tl.freq) * SAMPLE_RATE / 4294967296.0;
        last_drift    = tl.drift;
        $display("%0d: SFD at %0d, freq %0.1f Hz, drift %0d", cycle, tl.sfd_idx, last_freq_hz,
                 tl.drift);
      end
      if (fectl.hold_dc) begin
        hold_seen = 1'b1;
      end
    end
  end

  // SFD level test of each tracked pair, read inside acquisition, so that a
  // replay case can show that it holds the weak pair it was made for
  bit pair_weak[int];

  always @(posedge clk) begin
    if (rst_n && evt.acquired) pair_weak.delete();
    if (rst_n && u_acq.u_ctrl.raw_hit_r5 && !u_acq.u_ctrl.in_search) begin
      pair_weak[int'(u_acq.u_ctrl.pair_num_r)] = u_acq.u_ctrl.raw_weak_r5;
    end
  end

  // ===========================================================================
  // Sample over four times the candidate at an edge of the confirmation
  // ===========================================================================
  // The edge clock is the first clock after the window closes (EDGE_CLOSE)
  // or the clock of a failed confirmation (EDGE_FAILED). A detected sample
  // there over four times the candidate must become the candidate of a new
  // window in the next clock. With EDGE_OPEN a detected sample in the clock
  // of a failed confirmation that is not over four times the candidate must
  // open a window as a first crossing in ST_SEARCH does, so the candidate in
  // the next clock is that sample or the look-back's larger one.
  localparam int EDGE_NONE = 0;
  localparam int EDGE_CLOSE = 1;
  localparam int EDGE_FAILED = 2;
  localparam int EDGE_OPEN = 3;

  int                                edge_kind = EDGE_NONE;
  int                                edge_hits = 0;
  longint                            edge_clocks[$];
  longint                            edge_bases[$];
  bit                                edge_pending = 1'b0;
  logic   [              SIDX_W-1:0] edge_idx;
  logic   [              SIDX_W-1:0] edge_det_idx;
  logic   [mub_acq_pkg::WIN_W - 1:0] edge_m;
  logic   [              SIDX_W-1:0] lane2_idx_last;

  always @(posedge clk) begin
    logic [SIDX_W-1:0] base;
    bit                at_edge;
    bit                grow;
    base = lane2_idx_last - SIDX_W'(2);
    lane2_idx_last = u_acq.u_ctrl.lane2_idx_b1;
    if (rst_n && edge_kind != EDGE_NONE) begin
      if (edge_pending && edge_kind == EDGE_OPEN) begin
        edge_pending = 1'b0;
        check(u_acq.u_ctrl.state_r == 3'd2 && u_acq.u_ctrl.cand_idx_r == edge_idx
              && u_acq.u_ctrl.cand_m_r == edge_m, $sformatf(
              "sample %0d at the failed confirmation did not open a window: expected state 2, candidate %0d (metric %0d), seen state %0d, candidate %0d (metric %0d)",
              edge_idx, edge_idx, edge_m, u_acq.u_ctrl.state_r, u_acq.u_ctrl.cand_idx_r,
              u_acq.u_ctrl.cand_m_r));
      end else if (edge_pending) begin
        edge_pending = 1'b0;
        check(u_acq.u_ctrl.state_r == 3'd2 && u_acq.u_ctrl.cand_idx_r == edge_idx
              && u_acq.u_ctrl.cand_m_r == edge_m, $sformatf(
              "sample %0d (metric %0d) over four times the candidate not taken: state %0d, candidate %0d (metric %0d)",
              edge_idx, edge_m, u_acq.u_ctrl.state_r, u_acq.u_ctrl.cand_idx_r,
              u_acq.u_ctrl.cand_m_r));
      end
      if (edge_kind == EDGE_CLOSE) begin
        at_edge = u_acq.u_ctrl.state_r == 3'd3 && u_acq.u_ctrl.arm_pending_r;
      end else begin
        at_edge = u_acq.u_ctrl.state_r == 3'd3 && u_acq.trk_done && !u_acq.trk_found;
      end
      at_edge = at_edge && rx_cmd.arm && !u_acq.u_ctrl.restart;
      grow = {2'b00, u_acq.u_ctrl.best_b2.m} > {u_acq.u_ctrl.cand_m_r, 2'b00};
      if (at_edge) begin
        edge_clocks.push_back(cycle);
        edge_bases.push_back(longint'(base));
      end
      if (at_edge && u_acq.u_ctrl.any_det_b2 && edge_kind != EDGE_OPEN && grow) begin
        edge_hits++;
        edge_pending = 1'b1;
        edge_idx     = u_acq.u_ctrl.best_idx_b2;
        edge_m       = u_acq.u_ctrl.best_b2.m;
        $display("%0d: sample %0d (metric %0d) over four times the candidate %0d (metric %0d)",
                 cycle, edge_idx, edge_m, u_acq.u_ctrl.cand_idx_r, u_acq.u_ctrl.cand_m_r);
      end

      // Opening as in ST_SEARCH, the look-back's sample when it is larger
      if (at_edge && u_acq.u_ctrl.any_det_b2 && edge_kind == EDGE_OPEN && !grow) begin
        edge_hits++;
        edge_pending = 1'b1;
        edge_det_idx = u_acq.u_ctrl.best_idx_b2;
        if (u_acq.u_ctrl.look_valid_r && u_acq.u_ctrl.look_m_r > u_acq.u_ctrl.best_b2.m) begin
          edge_idx = u_acq.u_ctrl.look_idx_r;
          edge_m   = u_acq.u_ctrl.look_m_r;
        end else begin
          edge_idx = u_acq.u_ctrl.best_idx_b2;
          edge_m   = u_acq.u_ctrl.best_b2.m;
        end
        $display("%0d: sample %0d (metric %0d) detected at the failed confirmation of %0d (metric %0d), opening at %0d (metric %0d)",
                 cycle, u_acq.u_ctrl.best_idx_b2, u_acq.u_ctrl.best_b2.m,
                 u_acq.u_ctrl.cand_idx_r, u_acq.u_ctrl.cand_m_r, edge_idx, edge_m);
      end
    end
  end

  // ===========================================================================
  // Start from unknown or random state
  // ===========================================================================
  // reset_clock counts from 0 in the clock in which rst_n rises. The checks
  // read the values that each clock holds before its closing edge.
  localparam int PICK_CLOCKS = 2;
  // Openings after reset and after a restart, as the acquisition description gives them
  localparam int RESET_LOOK_CLOCK = 706;
  localparam int RESET_SEARCH_CLOCK = 720;
  localparam int RESTART_CORR_CLOCK = 344;
  localparam int RESTART_LOOK_CLOCK = 685;
  localparam int RESTART_SEARCH_CLOCK = 699;
  localparam int QUIET_CLOCKS = 1100;
  localparam int X_REPORTS = 8;

  int   reset_clock = -1;
  bit   x_checks = 1'b0;
  bit   quiet_checks = 1'b0;
  int   x_failures = 0;
  int   metric_known_clock = -1;
  int   look_open_clock = -1;
  int   search_clock = -1;
  int   corr_open_clock = -1;
  int   abort_clock = -1;
  int   abort_look_clock = -1;
  int   abort_search_clock = -1;
  int   abort_corr_clock = -1;
  // Unknown in a four-state simulator only
  logic never_driven;

  function automatic void x_fail(string what);
    x_failures++;
    if (x_failures <= X_REPORTS) fail($sformatf("clock %0d after reset: %s", reset_clock, what));
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_clock = -1;
    end else begin
      reset_clock++;
    end
    fe_filling <= reset_clock + 1 < u_fe.LATENCY;
    fill_word  <= {$urandom, $urandom};

    if (rst_n && x_checks) begin
      // Control state
      if ($isunknown(u_acq.u_ctrl.state_r)) x_fail("state_r unknown");
      if ($isunknown(u_acq.u_ctrl.refill_r)) x_fail("refill_r unknown");
      if ($isunknown({u_acq.u_ctrl.look_valid_r, u_acq.u_ctrl.look_left_r})) begin
        x_fail("look-back state unknown");
      end
      if ($isunknown({u_acq.u_ctrl.cand_m_r, u_acq.u_ctrl.cand_high_r, u_acq.u_ctrl.cand_vals_r,
                      u_acq.u_ctrl.cand_idx_r, u_acq.u_ctrl.cand_cnt_r})) begin
        x_fail("candidate unknown");
      end
      if ($isunknown({u_acq.u_ctrl.arm_pending_r, u_acq.u_ctrl.raw_armed_r,
                      u_acq.u_ctrl.raw_hit_r5, u_acq.u_ctrl.upd_r, u_acq.u_ctrl.pair_num_r,
                      u_acq.u_ctrl.miss_r, u_acq.u_ctrl.hold_r, u_acq.u_ctrl.restart})) begin
        x_fail("frame state unknown");
      end
      if ($isunknown({u_acq.u_ctrl.trk_arm_r, u_acq.u_ctrl.trk_confirm_r, u_acq.u_ctrl.fq_go_r,
                      u_acq.u_ctrl.fq_clear_r, u_acq.u_ctrl.fq_mode_r})) begin
        x_fail("unit commands unknown");
      end
      if ($isunknown({u_acq.u_track.state_r, u_acq.trk_done, u_acq.trk_found,
                      u_acq.u_freq.state_r, u_acq.fq_busy, u_acq.fq_fine_done,
                      u_acq.fq_reject, u_acq.thr_valid})) begin
        x_fail("pair window or carrier unit state unknown");
      end
      if ($isunknown(evt)) x_fail("acq_evt unknown");
      if ($isunknown({tl.frame_start, tl.pair, tl.est_start, tl.sfd, tl.release_fe, tl.abort})) begin
        x_fail("timeline strobes unknown");
      end
      if ($isunknown({corr.valid, fectl.nco_load, fectl.hold_dc, fectl.hold_agc})) begin
        x_fail("o_corr.valid or front-end control unknown");
      end

      // Data that the control reads must be known where it reads it
      if (corr.valid && $isunknown({corr.idx, corr.ca, corr.cb})) begin
        x_fail("o_corr.valid with unknown correlations");
      end
      if ((u_acq.u_ctrl.look_on || u_acq.u_ctrl.state_r != 3'd0)
          && $isunknown({u_acq.u_ctrl.any_det_b2, u_acq.u_ctrl.best_b2, u_acq.u_ctrl.best_idx_b2})) begin
        x_fail("look-back or search reads an unknown metric");
      end

      // First clock of the metric's last known stretch
      if ($isunknown(u_acq.metric.lane)) begin
        metric_known_clock = -1;
      end else if (metric_known_clock < 0) begin
        metric_known_clock = reset_clock;
      end
    end

    // Openings after reset and after rx_cmd.abort, counted from its clock
    if (rst_n) begin
      if (look_open_clock < 0 && u_acq.u_ctrl.look_on === 1'b1) look_open_clock = reset_clock;
      if (search_clock < 0 && u_acq.u_ctrl.state_r === 3'd1) search_clock = reset_clock;
      if (corr_open_clock < 0 && corr.valid === 1'b1) corr_open_clock = reset_clock;
      if (rx_cmd.abort) begin
        abort_clock        = 0;
        abort_look_clock   = -1;
        abort_search_clock = -1;
        abort_corr_clock   = -1;
      end else if (abort_clock >= 0) begin
        abort_clock++;
        if (abort_look_clock < 0 && u_acq.u_ctrl.look_on) abort_look_clock = abort_clock;
        if (abort_search_clock < 0 && u_acq.u_ctrl.state_r == 3'd1) abort_search_clock = abort_clock;
        // o_corr.valid first falls, then rises again
        if (abort_corr_clock < 0 && !corr.valid) begin
          abort_corr_clock = -2;
        end else if (abort_corr_clock == -2 && corr.valid) begin
          abort_corr_clock = abort_clock;
        end
      end
    end

    // No candidate or acquisition before the first preamble
    if (rst_n && quiet_checks) begin
      if (!(u_acq.u_ctrl.state_r inside {3'd0, 3'd1}) || u_acq.u_ctrl.look_valid_r
          || evt != '0 || tl.frame_start || tl.pair) begin
        x_fail($sformatf("candidate or event without a preamble, state %0d, look-back %0d",
                         u_acq.u_ctrl.state_r, u_acq.u_ctrl.look_valid_r));
      end
    end
  end

  // ===========================================================================
  // Watchdog
  // ===========================================================================
  always @(posedge clk) begin
    cycle++;
    if (cycle > max_cycles) begin
      $display("TEST FAILED");
      $fatal(1, "watchdog: %0d clocks", cycle);
    end
  end

  // ===========================================================================
  // Helpers
  // ===========================================================================
  task automatic wait_clocks(int n);
    repeat (n) @(posedge clk);
  endtask

  function automatic longint now_idx();
    return longint'(dev_time[TIME_W-1:TIME_W-SIDX_W]);
  endfunction

  task automatic wait_event(ref int counter, input int target, input int limit, input string what);
    int waited;
    waited = 0;
    while (counter < target && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    check(counter >= target, $sformatf("%s not seen within %0d clocks", what, limit));
  endtask

  task automatic do_reset();
    rst_n = 1'b0;
    wait_clocks(4);
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  // Frame start a little after now, so the receiver has refilled
  function automatic longint start_after(int clocks);
    return now_idx() + longint'(clocks * LANES);
  endfunction

  // Frame record cleared between the frames of one test, whose channel
  // frames have all ended, so their slots are reused
  task automatic clear_frame_record();
    num_frames     = 0;
    acquired_count = 0;
    sfd_count      = 0;
    release_count  = 0;
    est_pair       = -1;
    hold_seen      = 1'b0;
    first_pair_k   = -1;
    worst_peak_err = 0.0;
  endtask

  // One key of a recorded frame's frame.txt, -1 when missing
  function automatic int frame_key(string dir, string key);
    return file_key({dir, "/frame.txt"}, key);
  endfunction

  // One key=value line of a file, -1 when missing
  function automatic int file_key(string path, string key);
    int    file;
    int    result;
    string text;
    int    width;
    result = -1;
    width  = key.len();
    file   = $fopen(path, "r");
    if (file == 0) return -1;
    while ($fgets(text, file) != 0) begin
      int value;
      if (text.len() > width + 1 && text.substr(0, width - 1) == key &&
          text.getc(width) == "=") begin
        if ($sscanf(text.substr(width + 1, text.len() - 1), "%d", value) == 1) result = value;
      end
    end
    $fclose(file);
    return result;
  endfunction

  // Single frame: acquisition, pair timeline, offset and SFD
  task automatic run_frame(real delay, real freq_hz, real amp, int n_rep, int blank_pair,
                           int arm_delay_pairs);
    int fi;
    real exp_word;
    real got_word;
    real exp_drift;
    longint start;
    start = start_after(1200);
    fi = num_frames;
    cfg.n_rep = 8'(n_rep);
    add_frame(start, delay, freq_hz, amp, n_rep, blank_pair);
    if (echo_amp > 0.0) begin
      add_frame(start, delay + echo_delay, freq_hz, amp * echo_amp, n_rep, blank_pair);
    end
    frame_under_test = fi;
    if (arm_delay_pairs > 0) begin
      @(negedge clk);
      rx_cmd.arm = 1'b0;
      wait_clocks(1200 + arm_delay_pairs * PAIR_SAMPLES / LANES);
      @(negedge clk);
      rx_cmd.arm = 1'b1;
    end

    // Search from a chosen sample after the a peak of pair ARM_PAIR. The
    // detection of that peak completes when its b segment has been
    // correlated, so the correlator index then leads it by SEG_SAMPLES.
    if (arm_after_peak >= 0) begin
      longint arm_idx;
      @(negedge clk);
      rx_cmd.arm = 1'b0;
      arm_idx = longint'($floor(expected_peak(fi, ARM_PAIR))) + SEG_SAMPLES + arm_after_peak;
      while (!(corr.valid && longint'(corr.idx) >= arm_idx)) @(posedge clk);
      @(negedge clk);
      rx_cmd.arm = 1'b1;
    end
    wait_event(sfd_count, 1, (n_rep + SFD_PAIRS + 4) * 700 + 2000, "SFD");
    if (sfd_count >= 1) begin
      real exp_sfd;
      exp_sfd = expected_sfd(fi);
      // sfd_idx holds the whole sample of the tracked peak, peak_frac the rest
      check(fabs(last_sfd_pos - exp_sfd) <= 0.75, $sformatf(
            "sfd_idx %0d with fraction %0.3f, expected %0.3f", last_sfd_idx, last_sfd_pos, exp_sfd
            ));
      exp_word = freq_hz / SAMPLE_RATE * 4294967296.0;
      got_word = last_freq_hz / SAMPLE_RATE * 4294967296.0;
      check(fabs(last_freq_hz - freq_hz) <= FREQ_TOL_HZ, $sformatf(
            "carrier offset %0.1f Hz expected %0.1f Hz", last_freq_hz, freq_hz));
      exp_drift = -freq_hz / CARRIER * 68719476736.0;
      check(fabs(real'(last_drift) - exp_drift) <= FREQ_TOL_HZ / CARRIER * 68719476736.0, $sformatf(
            "drift %0d expected %0.0f", last_drift, exp_drift));
      check(est_pair == 4, $sformatf("est_start on pair %0d", est_pair));
      check(hold_seen, "hold_dc never asserted");
      check(fectl.hold_dc && fectl.hold_agc, "holds released before the header end");
      $display("frame: freq %0.1f Hz (word %0.0f, expected %0.0f), worst peak error %0.3f",
               last_freq_hz, got_word, exp_word, worst_peak_err);
    end

    if (hdr_stop) begin
      // Header error: release in the clock after the stop
      wait_clocks(100);
      @(negedge clk);
      rxhdr.stop = 1'b1;
      @(negedge clk);
      rxhdr.stop = 1'b0;
      wait_clocks(2);
      check(release_count == 1, $sformatf("%0d releases after the header stop", release_count));
    end else if (cfg.sts_mode) begin
      // STS frame: no header, release 1,024 samples after its last sample
      longint sts_end;
      case (cfg.sts_seg)
        2'd0:    sts_end = last_sfd_idx + STS_SEG_SAMPLES - 1;
        2'd1:    sts_end = last_sfd_idx + 2 * STS_SEG_SAMPLES - 1;
        default: sts_end = last_sfd_idx + STS_SEG_MAX * STS_SEG_SAMPLES - 1;
      endcase
      wait_event(release_count, 1, (STS_SEG_MAX * STS_SEG_SAMPLES + 2 * SEG_SAMPLES) / LANES,
                 "STS release");
      check(smp.idx + 2 >= SIDX_W'(sts_end + SEG_SAMPLES), $sformatf(
            "STS released at front-end index %0d, end %0d", smp.idx, sts_end));
      check(smp.idx + 2 < SIDX_W'(sts_end + SEG_SAMPLES + 3 * LANES), $sformatf(
            "STS released late, at front-end index %0d, end %0d", smp.idx, sts_end));
    end else begin
      // Header end 600 samples after the SFD reference, release 1,024 samples later
      @(negedge clk);
      rxhdr.end_idx = SIDX_W'(last_sfd_idx + 600);
      rxhdr.valid   = 1'b1;
      @(negedge clk);
      rxhdr.valid = 1'b0;
      wait_event(release_count, 1, 1200, "release");
      check(smp.idx + 2 >= rxhdr.end_idx + SEG_SAMPLES, $sformatf(
            "released at front-end index %0d, end %0d", smp.idx, rxhdr.end_idx));
      check(smp.idx + 2 < rxhdr.end_idx + SEG_SAMPLES + 3 * LANES, $sformatf(
            "released late, at front-end index %0d, end %0d", smp.idx, rxhdr.end_idx));
    end
    check(!fectl.hold_dc && !fectl.hold_agc, "holds kept after release");
    for (int i = fi; i < num_frames; i++) begin
      frames[i].active = 1'b0;
    end
  endtask

  // ===========================================================================
  // Tests
  // ===========================================================================
  string test_name;
  int    seed;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    if (!$value$plusargs("test=%s", test_name)) test_name = "basic";

    max_cycles         = 200000;
    cycle              = 0;
    errors             = 0;
    checks             = 0;
    acquired_count     = 0;
    sfd_count          = 0;
    timeout_count      = 0;
    release_count      = 0;
    abort_count        = 0;
    pair_count         = 0;
    corr_checked       = 0;
    hold_seen          = 1'b0;
    hdr_stop           = 1'b0;
    arm_after_peak     = -1;
    echo_delay         = 0.0;
    echo_amp           = 0.0;
    check_after_cycle  = 0;
    track_checked      = 1'b1;
    lenient            = 1'b0;
    track_bad          = 0;
    track_late         = 0;
    longest_bad_track  = 0;
    first_pair_k       = -1;
    worst_peak_err     = 0.0;
    sign_errors        = 0;
    peak_errors        = 0;
    num_frames         = 0;
    noise_sigma        = 8.0;
    frame_under_test   = -1;
    est_pair           = -1;
    corr_check_from    = 0;
    corr_check_to      = 0;

    cfg                = '0;
    cfg.n_rep          = 8'd16;
    cfg.n_cir          = 7'd8;
    cfg.carrier_ratio2 = 5'd16;
    live               = '0;
    live.det_threshold = 16'd2048;
    rx_cmd             = '0;
    rxhdr              = '0;
    rst_n              = 1'b0;
    build_golay();

    // A replay case sets the bank and threshold of its recording before reset
    if (test_name == "replay") begin
      if (!$value$plusargs("case=%s", case_dir)) fail("+case=DIR not given");
      load_replay(case_dir);
      cfg.n_rep          = 8'(file_key({case_dir, "/case.txt"}, "n_rep"));
      cfg.carrier_ratio2 = 5'(file_key({case_dir, "/case.txt"}, "carrier_halves"));
      live.det_threshold = 16'(file_key({case_dir, "/case.txt"}, "det_threshold"));
      noise_sigma        = 0.0;
    end

    // Unknown or random state and front-end fill from the first clock
    if (test_name == "x_start") begin
      fill_mode = FILL_UNKNOWN;
      x_checks  = 1'b1;
    end
    if (test_name == "quiet_start") begin
      fill_mode   = FILL_RANDOM;
      noise_sigma = 0.0;
    end
    if (test_name inside {"x_start", "quiet_start"}) quiet_checks = 1'b1;

    do_reset();
    @(negedge clk);
    rx_cmd.arm = 1'b1;

    case (test_name)

      // Correlator against a direct correlation, then one frame at -15 dB
      "basic": begin
        real delay;
        int  delay_64;
        int  amp_milli;
        int  n_rep;
        delay = real'($urandom_range(0, 63)) / 64.0;
        if ($value$plusargs("delay64=%d", delay_64)) delay = real'(delay_64) / 64.0;
        if (!$value$plusargs("amp_milli=%d", amp_milli)) amp_milli = 2000;
        if (!$value$plusargs("n_rep=%d", n_rep)) n_rep = 16;
        corr_check_from = start_after(1200) + 400;
        corr_check_to   = corr_check_from + 2400;
        run_frame(delay, 0.0, real'(amp_milli) / 1000.0, n_rep, -1, 0);
        check(corr_checked >= 2000, $sformatf("only %0d correlations checked", corr_checked));
      end

      // STS frames of 1, 2 and 4 segments release without a header, then a
      // frame with a header releases on it again
      "sts": begin
        max_cycles = 400000;
        for (int code = 0; code < 3; code++) begin
          clear_frame_record();
          cfg.sts_mode = 1'b1;
          cfg.sts_seg  = 2'(code);
          run_frame(real'($urandom_range(0, 63)) / 64.0, 100.0e3, 2.0, 16, -1, 0);
        end
        clear_frame_record();
        cfg.sts_mode = 1'b0;
        run_frame(real'($urandom_range(0, 63)) / 64.0, 100.0e3, 2.0, 16, -1, 0);
      end

      // Highest offset, both signs, carrier ratio 8 with matching drift
      "cfo_pos": run_frame(real'($urandom_range(0, 63)) / 64.0, 319.5e3, 2.0, 16, -1, 0);
      "cfo_neg": run_frame(real'($urandom_range(0, 63)) / 64.0, -319.5e3, 2.0, 16, -1, 0);

      // Pair 1 missing, so a detection on pair 0 is not confirmed and
      // acquisition confirms on pair 3 or later
      "missed": begin
        run_frame(0.25, 100.0e3, 2.0, 20, 1, 0);
        check(acquired_count == 1, $sformatf("%0d acquisitions", acquired_count));
        check(first_pair_k >= 4, $sformatf("first tracked pair is k=%0d", first_pair_k));
      end

      // Armed late, so the SFD arrives inside the channel estimate, and the
      // header ends with an error
      "early_sfd": begin
        hdr_stop = 1'b1;
        run_frame(0.5, -50.0e3, 2.0, 16, -1, 9);
      end

      // Noise alone: no SFD, and every false alarm ends in a time-out. The
      // noise lasts until NOISE_ALARMS false alarms or NOISE_PAIRS_MAX pairs.
      "noise": begin
        int waited;
        int noise_pairs;
        max_cycles = 300000;
        // Threshold at three times the noise mean, so false alarms happen
        live.det_threshold = 16'd768;
        noise_pairs = 0;
        while (acquired_count < NOISE_ALARMS && noise_pairs < NOISE_PAIRS_MAX) begin
          wait_clocks(PAIR_SAMPLES / LANES);
          noise_pairs++;
        end
        @(negedge clk);
        live.det_threshold = 16'd2048;
        waited = 0;
        while (acquired_count != timeout_count && waited < 30 * PAIR_SAMPLES / LANES) begin
          @(posedge clk);
          waited++;
        end
        $display("noise: %0d false alarms in %0d pairs, %0d ended", acquired_count, noise_pairs,
                 timeout_count);
        check(sfd_count == 0, $sformatf("%0d false SFDs", sfd_count));
        check(acquired_count >= 1, "no false alarm at three times the noise mean");
        check(acquired_count == timeout_count, $sformatf(
              "%0d false alarms, %0d ended", acquired_count, timeout_count));
        // A frame after the noise must still be found
        acquired_count = 0;
        run_frame(0.0, 0.0, 2.0, 16, -1, 0);
      end

      // Strong preamble at the highest offset with an echo 20 samples after
      // the first path at -3 dB, where the a correlator also answers the b
      // segment with about a third of the peak. The search starts at several
      // samples around the a peak of pair ARM_PAIR, among them between the
      // first path and its echo.
      "late_arm": begin
        int offsets[$];
        max_cycles  = 400000;
        noise_sigma = 4.0;
        echo_delay  = 20.0;
        echo_amp    = 0.7;
        for (int offset = 0; offset <= 66; offset += 6) begin
          offsets.push_back(offset);
        end
        foreach (offsets[i]) begin
          clear_frame_record();
          arm_after_peak = offsets[i];
          $display("armed %0d samples after the a peak of pair %0d", offsets[i], ARM_PAIR);
          run_frame(0.0, 319.5e3, 8.0, 16, -1, 0);
          @(negedge clk);
          rx_cmd.arm       = 1'b0;
          frame_under_test = -1;
          check(acquired_count == 1, $sformatf("%0d acquisitions", acquired_count));
          check(first_pair_k >= ARM_PAIR + 2 && first_pair_k <= ARM_PAIR + 3, $sformatf(
                "armed %0d samples after pair %0d, first tracked pair is k=%0d",
                offsets[i],
                ARM_PAIR,
                first_pair_k
                ));
          wait_clocks(2000);
        end
      end

      // Abort in mid-preamble, refill, then the next frame
      "abort": begin
        longint start;
        int     invalid_clocks;
        start = start_after(1200);
        add_frame(start, 0.0, 150.0e3, 2.0, 32, -1);
        frame_under_test = 0;
        wait_event(acquired_count, 1, 12000, "acquisition");
        wait_clocks(6 * PAIR_SAMPLES / LANES);
        @(negedge clk);
        rx_cmd.abort = 1'b1;
        @(negedge clk);
        rx_cmd.abort = 1'b0;
        wait_clocks(2);
        check(abort_count == 1, "no tl.abort after rx abort");
        check(!fectl.hold_dc, "hold kept after abort");
        invalid_clocks = 0;
        while (!corr.valid && invalid_clocks < 1000) begin
          @(posedge clk);
          invalid_clocks++;
        end
        check(invalid_clocks >= 339 && invalid_clocks <= 345, $sformatf(
              "correlator refill took %0d clocks", invalid_clocks));
        frames[0].active = 1'b0;
        frame_under_test = -1;
        wait_clocks(2000);
        run_frame(0.75, -200.0e3, 2.0, 16, -1, 0);
        check(sfd_count == 1, $sformatf("%0d SFDs", sfd_count));
      end

      // Fractions next to a whole sample over a long preamble at -15 dB.
      // Measured from floor(T), a pair kept about half its plateau there.
      "fraction_edge": begin
        int fractions[$];
        max_cycles = 600000;
        fractions  = '{0, 1, 2, 3, 60, 61, 62, 63};
        foreach (fractions[i]) begin
          clear_frame_record();
          $display("fraction %0d/64", fractions[i]);
          run_frame(real'(fractions[i]) / 64.0, 0.0, 2.0, 64, -1, 0);
          wait_clocks(2000);
        end
      end

      // The header and payload of a recorded frame alone at 15 dB per sample.
      // A false track on them must end within DATA_TRACK_PAIRS pairs and give
      // no SFD.
      "data": begin
        string  dir;
        int     sfd_offset;
        int     file;
        longint track_start;
        int     longest;
        int     length;
        max_cycles  = 400000;
        noise_sigma = 1.0;
        if (!$value$plusargs("vec=%s", dir)) fail("+vec=DIR not given");
        file = $fopen({dir, "/frame.txt"}, "r");
        sfd_offset = -1;
        if (file != 0) begin
          string text;
          while ($fgets(
              text, file
          ) != 0) begin
            int value;
            if ($sscanf(text, "sfd_offset=%d", value) == 1) sfd_offset = value;
          end
          $fclose(file);
        end
        check(sfd_offset > 0, $sformatf("no sfd_offset in %s/frame.txt", dir));
        add_recorded_frame(start_after(1200), 150.0e3, 7.95, dir, sfd_offset);
        length = frames[num_frames-1].chips.size();
        check(length > 10 * PAIR_SAMPLES, $sformatf("only %0d data samples", length));
        longest = 0;
        track_start = -1;
        for (int clock = 0; clock < (length + 3600) / LANES + 3000; clock++) begin
          @(posedge clk);
          if (evt.acquired) track_start = cycle;
          if (evt.sfd_timeout && track_start >= 0) begin
            if (int'(cycle - track_start) > longest) longest = int'(cycle - track_start);
            track_start = -1;
          end
        end
        $display("data: %0d false alarms, %0d ended, longest track %0d clocks", acquired_count,
                 timeout_count, longest);
        check(sfd_count == 0, $sformatf("%0d false SFDs", sfd_count));
        check(acquired_count == timeout_count, $sformatf(
              "%0d false alarms, %0d ended", acquired_count, timeout_count));
        check(longest <= DATA_TRACK_PAIRS * PAIR_SAMPLES / LANES, $sformatf(
              "a false track lasted %0d clocks", longest));
      end

      // A weak frame is tracked when a frame 20 dB stronger starts, placed so
      // that one of its large sidelobes (494 samples after its a peak) falls
      // on the tracked peak. The weak track must end within CAPTURE_PAIRS
      // pairs and the strong frame be acquired and pass the frame checks.
      "capture": begin
        longint start;
        int     weak_frame;
        int     strong_frame;
        real    exp_sfd;
        max_cycles = 200000;
        noise_sigma = 2.0;
        start = start_after(1200);
        weak_frame = num_frames;
        add_frame(start, 0.3, 50.0e3, 0.5, 32, -1);
        wait_event(acquired_count, 1, 6 * PAIR_SAMPLES / LANES, "acquisition of the weak frame");
        strong_frame = num_frames;
        add_frame(start + 6 * PAIR_SAMPLES - 494, 0.3, 50.0e3, 5.0, 16, -1);
        wait_event(timeout_count, 1, (2 + CAPTURE_PAIRS) * PAIR_SAMPLES / LANES,
                   "end of the weak track");
        frame_under_test = strong_frame;
        wait_event(sfd_count, 1, 24 * PAIR_SAMPLES / LANES, "SFD of the strong frame");
        if (sfd_count >= 1) begin
          exp_sfd = expected_sfd(strong_frame);
          check(fabs(last_sfd_pos - exp_sfd) <= 0.75, $sformatf(
                "sfd_idx with fraction %0.3f, expected %0.3f", last_sfd_pos, exp_sfd));
          check(fabs(last_freq_hz - 50.0e3) <= FREQ_TOL_HZ, $sformatf(
                "carrier offset %0.1f Hz", last_freq_hz));
          check(est_pair == 4, $sformatf("est_start on pair %0d", est_pair));
        end
        check(acquired_count == 2, $sformatf("%0d acquisitions", acquired_count));
        frames[weak_frame].active   = 1'b0;
        frames[strong_frame].active = 1'b0;
      end

      // Continuous listening after a header error. A recorded rate-0 frame is
      // acquired and its header stopped, so the search restarts while the
      // payload section is on air. A second frame follows the first one's
      // last sample after each gap. Every track on the payload must end, and
      // the second frame must be found with its SFD.
      "hdr_gap": begin
        int  vec_count;
        int  gaps[$];
        int  noise_milli;
        real amp;
        real freq_hz;
        max_cycles = 4000000;
        lenient    = 1'b1;
        if (!$value$plusargs("vec_count=%d", vec_count)) fail("+vec_count=N not given");
        if (!$value$plusargs("noise_milli=%d", noise_milli)) noise_milli = 1000;
        noise_sigma = real'(noise_milli) / 1000.0;
        amp         = 7.95;
        freq_hz     = 150.0e3;
        gaps        = '{300, PAIR_SAMPLES / LANES, 2 * PAIR_SAMPLES / LANES, 4 * PAIR_SAMPLES / LANES};
        for (int vec = 0; vec < vec_count; vec++) begin
          string  dir;
          int     sfd_offset;
          int     mhr_len;
          int     payload_len;
          int     n_rep;
          int     hdr_blocks;
          void'($value$plusargs($sformatf("vec%0d=%%s", vec), dir));
          sfd_offset  = frame_key(dir, "sfd_offset");
          mhr_len     = frame_key(dir, "mhr_len");
          payload_len = frame_key(dir, "payload_len");
          n_rep       = frame_key(dir, "n_rep");
          check(sfd_offset > 0 && mhr_len >= 0 && n_rep >= 16, $sformatf(
                "frame.txt of %s incomplete", dir));
          hdr_blocks = 1 + (8 * mhr_len + 16 + 23) / 24;
          foreach (gaps[g]) begin
            int     first;
            int     second;
            int     length;
            int     timeouts_before;
            longint start;
            longint stop_idx;
            longint second_start;
            real    ppm;
            clear_frame_record();
            timeout_count     = 0;
            frame_under_test  = -1;
            check_after_cycle = 0;
            cfg.n_rep         = 8'(n_rep);
            start             = start_after(1200);
            first             = num_frames;
            add_recorded_frame(start, freq_hz, amp, dir, 0);
            length = frames[first].chips.size();
            ppm    = frames[first].ppm;

            // Second frame after the gap, on a fractional delay of its own
            second_start = start + longint'($ceil(real'(length) / (1.0 + ppm)))
                         + longint'(gaps[g] * LANES);
            second = num_frames;
            add_frame(second_start, real'($urandom_range(0, 63)) / 64.0, freq_hz, amp, 16, -1);
            $display("payload %0d octets, gap %0d clocks: first frame %0d to %0d, second at %0d",
                     payload_len, gaps[g], start, start + length, second_start);

            wait_event(sfd_count, 1, (n_rep + SFD_PAIRS + 4) * 700 + 2000, "SFD of the first frame");
            check(fabs(last_sfd_pos - (real'(start) + real'(sfd_offset) / (1.0 + ppm))) <= 0.75,
                  $sformatf("first frame SFD at %0.3f", last_sfd_pos));

            // Header error reported up to one block after the header section
            stop_idx = start + longint'(real'(sfd_offset + hdr_blocks * 4096
                                              + $urandom_range(0, 4096)) / (1.0 + ppm));
            while (longint'(smp.idx) < stop_idx) @(posedge clk);
            @(negedge clk);
            rxhdr.stop = 1'b1;
            @(negedge clk);
            rxhdr.stop = 1'b0;
            wait_clocks(2);
            check(release_count == 1, $sformatf("%0d releases after the header stop",
                                                release_count));
            check(!fectl.hold_dc && !fectl.hold_agc, "holds kept after the header stop");

            // Tracks confirmed from the second frame's start on are checked against it
            while (now_idx() < second_start) @(posedge clk);
            frame_under_test  = second;
            check_after_cycle = cycle;
            timeouts_before   = timeout_count;
            longest_bad_track = 0;
            first_pair_k      = -1;
            wait_event(sfd_count, 2, (16 + SFD_PAIRS + 4) * 700 + 2000, "SFD of the second frame");
            if (sfd_count >= 2) begin
              check(fabs(last_sfd_pos - expected_sfd(second)) <= 0.75, $sformatf(
                    "second frame sfd_idx with fraction %0.3f, expected %0.3f", last_sfd_pos,
                    expected_sfd(second)));
              check(fabs(last_freq_hz - freq_hz) <= FREQ_TOL_HZ, $sformatf(
                    "second frame carrier offset %0.1f Hz", last_freq_hz));
              check(est_pair == 4, $sformatf("second frame est_start on pair %0d", est_pair));
            end
            check(sfd_count == 2, $sformatf("%0d SFDs", sfd_count));
            check(acquired_count == timeout_count + 2, $sformatf(
                  "%0d acquisitions, %0d ended by a time-out", acquired_count, timeout_count));
            check(longest_bad_track <= CAPTURE_PAIRS, $sformatf(
                  "a track off the second frame's path lasted %0d of its pairs", longest_bad_track));
            $display("payload %0d octets, gap %0d clocks: %0d false tracks, %0d ended after the second frame started, second frame tracked from k=%0d",
                     payload_len, gaps[g], acquired_count - 2, timeout_count - timeouts_before,
                     first_pair_k);

            @(negedge clk);
            rxhdr.end_idx = SIDX_W'(last_sfd_idx + 600);
            rxhdr.valid   = 1'b1;
            @(negedge clk);
            rxhdr.valid = 1'b0;
            wait_event(release_count, 2, 1200, "release of the second frame");
            frame_under_test = -1;
            frames[first].active  = 1'b0;
            frames[second].active = 1'b0;
            wait_clocks(1500);
          end
        end
      end

      // As capture, with the strong frame's a peak on the tracked peak itself,
      // the case of a track on a data section that a preamble follows
      "capture_aligned": begin
        longint start;
        int     weak_frame;
        int     strong_frame;
        int     shift;
        max_cycles  = 200000;
        noise_sigma = 2.0;
        lenient     = 1'b1;
        if (!$value$plusargs("shift=%d", shift)) shift = 0;
        start = start_after(1200);
        weak_frame = num_frames;
        add_frame(start, 0.3, 50.0e3, 0.5, 32, -1);
        wait_event(acquired_count, 1, 6 * PAIR_SAMPLES / LANES, "acquisition of the weak frame");
        strong_frame = num_frames;
        add_frame(start + 6 * PAIR_SAMPLES + shift, 0.3, 50.0e3, 5.0, 16, -1);
        frame_under_test  = strong_frame;
        check_after_cycle = cycle;
        wait_event(sfd_count, 1, 30 * PAIR_SAMPLES / LANES, "SFD of the strong frame");
        if (sfd_count >= 1) begin
          check(fabs(last_sfd_pos - expected_sfd(strong_frame)) <= 0.75, $sformatf(
                "sfd_idx with fraction %0.3f, expected %0.3f", last_sfd_pos,
                expected_sfd(strong_frame)));
          check(est_pair == 4, $sformatf("est_start on pair %0d", est_pair));
        end
        check(acquired_count == 2 && timeout_count == 1, $sformatf(
              "%0d acquisitions, %0d time-outs", acquired_count, timeout_count));
        check(longest_bad_track <= CAPTURE_PAIRS, $sformatf(
              "the weak track lasted %0d pairs of the strong frame", longest_bad_track));
        $display("capture_aligned: %0d acquisitions, %0d time-outs, strong frame tracked from k=%0d",
                 acquired_count, timeout_count, first_pair_k);
        frames[weak_frame].active   = 1'b0;
        frames[strong_frame].active = 1'b0;
      end

      // SFD pairs at 0.4 of the preamble's amplitude are refused and the frame
      // ends at the SFD time-out, SFD pairs at 0.7 are accepted
      "sfd_level": begin
        max_cycles      = 300000;
        noise_sigma     = 2.0;
        preamble_chip   = 10;
        sfd_chip        = 4;
        wait_clocks(2000);
        begin
          longint start;
          start = start_after(1200);
          // Pairs are not checked here, as the track runs on into the header
          add_frame(start, 0.25, 100.0e3, 0.2, 16, -1);
          wait_event(acquired_count, 1, 8000, "acquisition");
          wait_event(timeout_count, 1, 30 * PAIR_SAMPLES / LANES, "SFD time-out");
          check(sfd_count == 0, $sformatf("%0d SFDs on SFD pairs at 0.4", sfd_count));
          frames[num_frames-1].active = 1'b0;
        end
        wait_clocks(3000);
        clear_frame_record();
        sfd_chip = 7;
        run_frame(0.25, 100.0e3, 0.2, 16, -1, 0);
        check(sfd_count == 1, $sformatf("%0d SFDs on SFD pairs at 0.7", sfd_count));
      end

      // Front-end output of a recorded frame, checked against the float
      // receiver's pair timing and SFD on the same samples. The frame checks
      // apply except the release, which the record ends before. The case
      // must still hold a weak SFD pair, else it no longer tests the SFD rule.
      "replay": begin
        string  path;
        int     clocks;
        int     start_64;
        int     freq_hz;
        int     weak_pairs;
        frame_t f;
        path     = {case_dir, "/case.txt"};
        clocks   = file_key(path, "clocks");
        start_64 = file_key(path, "start_64");
        freq_hz  = file_key(path, "freq_hz");
        check(clocks > 0 && replay_words.size() == clocks, $sformatf(
              "%0d recorded clocks, case.txt gives %0d", replay_words.size(), clocks));
        check(start_64 >= 0 && freq_hz != -1 && cfg.n_rep >= 16, $sformatf(
              "case.txt of %s incomplete", case_dir));
        max_cycles        = longint'(clocks) + 20000;
        f.active          = 1'b0;
        f.start           = longint'(start_64 / 64);
        f.delay           = real'(start_64 % 64) / 64.0;
        f.ppm             = 0.0;
        f.freq_hz         = real'(freq_hz);
        f.amp             = 0.0;
        f.phase           = 0.0;
        f.n_rep           = int'(cfg.n_rep);
        f.blank_pair      = -1;
        frames[0]         = f;
        num_frames        = 1;
        frame_under_test  = 0;
        wait_event(sfd_count, 1, clocks, "SFD");
        if (sfd_count >= 1) begin
          check(fabs(last_sfd_pos - expected_sfd(0)) <= 0.75, $sformatf(
                "sfd_idx %0d with fraction %0.3f, expected %0.3f", last_sfd_idx, last_sfd_pos,
                expected_sfd(0)));
          check(fabs(last_freq_hz - f.freq_hz) <= FREQ_TOL_HZ, $sformatf(
                "carrier offset %0.1f Hz expected %0.1f Hz", last_freq_hz, f.freq_hz));
          check(fabs(real'(last_drift) + f.freq_hz / CARRIER * 68719476736.0)
                <= FREQ_TOL_HZ / CARRIER * 68719476736.0, $sformatf("drift %0d", last_drift));
          check(est_pair == 4, $sformatf("est_start on pair %0d", est_pair));
          check(hold_seen && fectl.hold_dc && fectl.hold_agc, "holds not kept to the SFD");
          weak_pairs = 0;
          for (int p = last_sfd_pair - SFD_PAIRS + 1; p <= last_sfd_pair; p++) begin
            check(pair_weak.exists(p), $sformatf("no level test seen for pair %0d", p));
            if (pair_weak.exists(p) && pair_weak[p]) weak_pairs++;
          end
          $display("replay: SFD on pair %0d, %0d weak SFD pairs, freq %0.1f Hz", last_sfd_pair,
                   weak_pairs, last_freq_hz);
          check(weak_pairs >= 1, "no weak SFD pair in the replayed frame");
        end
        check(acquired_count == 1 && timeout_count == 0, $sformatf(
              "%0d acquisitions, %0d time-outs", acquired_count, timeout_count));
      end

      // From unknown state, with the front end's fill unknown: control known
      // in every clock, the look-back opened in the first clock whose
      // metric is known, no candidate on noise, then the basic frame
      "x_start": begin
        check($isunknown(never_driven), "x_start needs a four-state simulator");
        while (reset_clock < QUIET_CLOCKS) @(posedge clk);
        quiet_checks = 1'b0;
        $display("metric known from clock %0d, look-back from %0d, search from %0d, o_corr.valid from %0d",
                 metric_known_clock, look_open_clock, search_clock, corr_open_clock);
        check(metric_known_clock >= 0 && look_open_clock == metric_known_clock + PICK_CLOCKS,
              $sformatf("look-back opened in clock %0d, metric known from clock %0d",
                        look_open_clock, metric_known_clock));
        check(look_open_clock == RESET_LOOK_CLOCK && search_clock == RESET_SEARCH_CLOCK,
              $sformatf("look-back from clock %0d and search from %0d, expected %0d and %0d",
                        look_open_clock, search_clock, RESET_LOOK_CLOCK, RESET_SEARCH_CLOCK));
        run_frame(real'($urandom_range(0, 63)) / 64.0, 0.0, 2.0, 16, -1, 0);
        check(x_failures == 0, $sformatf("%0d clocks with unknown control", x_failures));
      end

      // From a random state, with random samples in the front end's fill and
      // a silent input, whose energy and so the threshold are zero: any
      // metric left from the power-up contents is detected. Then noise, and
      // the basic frame once the threshold has settled.
      "quiet_start": begin
        while (reset_clock < QUIET_CLOCKS) @(posedge clk);
        quiet_checks = 1'b0;
        check(look_open_clock == RESET_LOOK_CLOCK && search_clock == RESET_SEARCH_CLOCK,
              $sformatf("look-back from clock %0d and search from %0d, expected %0d and %0d",
                        look_open_clock, search_clock, RESET_LOOK_CLOCK, RESET_SEARCH_CLOCK));
        check(x_failures == 0, $sformatf("%0d clocks with a candidate or event", x_failures));
        @(negedge clk);
        rx_cmd.arm  = 1'b0;
        noise_sigma = 8.0;
        wait_clocks(1000);
        @(negedge clk);
        rx_cmd.arm = 1'b1;
        run_frame(real'($urandom_range(0, 63)) / 64.0, 0.0, 2.0, 16, -1, 0);
      end

      // An acquisition whose event meets rx_cmd.arm low, aborted in the next
      // clock with arm low and then with arm rising in the abort clock. The
      // search restarts, acquires the same preamble again and finds its SFD.
      "abort_after_acq": begin
        max_cycles = 300000;
        for (int rearm = 0; rearm < 2; rearm++) begin
          longint start;
          int     fi;
          int     waited;
          clear_frame_record();
          abort_count   = 0;
          timeout_count = 0;
          pair_count    = 0;
          cfg.n_rep     = 8'd32;
          start = start_after(1200);
          fi = num_frames;
          add_frame(start, real'($urandom_range(0, 63)) / 64.0, 100.0e3, 2.0, 32, -1);
          frame_under_test = fi;

          waited = 0;
          while (!evt.acquired && waited < 12000) begin
            @(negedge clk);
            waited++;
          end
          check(evt.acquired, "acquisition not seen within 12000 clocks");
          rx_cmd.arm = 1'b0;
          @(negedge clk);
          rx_cmd.abort = 1'b1;
          rx_cmd.arm   = 1'(rearm);
          @(negedge clk);
          rx_cmd.abort = 1'b0;
          wait_clocks(3);
          check(abort_count == 1 && timeout_count == 0 && pair_count == 0, $sformatf(
                "after the abort: %0d tl.abort, %0d time-outs, %0d pairs",
                abort_count, timeout_count, pair_count));
          check(u_acq.u_ctrl.state_r == 3'd0 && !fectl.hold_dc && !corr.valid,
                "search not restarted by the abort");
          if (rearm == 0) begin
            wait_clocks(200);
            check(acquired_count == 1 && abort_count == 1 && pair_count == 0,
                  "events while disarmed");
            @(negedge clk);
            rx_cmd.arm = 1'b1;
          end

          wait_event(sfd_count, 1, 40 * PAIR_SAMPLES / LANES, "SFD after the restart");
          if (rearm == 1) begin
            $display("after the abort: o_corr.valid from clock %0d, look-back from %0d, search from %0d",
                     abort_corr_clock, abort_look_clock, abort_search_clock);
            check(abort_corr_clock == RESTART_CORR_CLOCK && abort_look_clock == RESTART_LOOK_CLOCK
                  && abort_search_clock == RESTART_SEARCH_CLOCK, $sformatf(
                  "after the abort: o_corr.valid from clock %0d, look-back from %0d, search from %0d",
                  abort_corr_clock, abort_look_clock, abort_search_clock));
          end
          check(acquired_count == 2 && timeout_count == 0, $sformatf(
                "%0d acquisitions, %0d time-outs", acquired_count, timeout_count));
          if (sfd_count >= 1) begin
            check(fabs(last_sfd_pos - expected_sfd(fi)) <= 0.75, $sformatf(
                  "sfd_idx with fraction %0.3f, expected %0.3f", last_sfd_pos, expected_sfd(fi)));
            check(est_pair == 4, $sformatf("est_start on pair %0d", est_pair));
          end
          @(negedge clk);
          rxhdr.end_idx = SIDX_W'(last_sfd_idx + 600);
          rxhdr.valid   = 1'b1;
          @(negedge clk);
          rxhdr.valid = 1'b0;
          wait_event(release_count, 1, 1200, "release");
          frames[fi].active = 1'b0;
          frame_under_test  = -1;
          wait_clocks(2000);
        end
      end

      // A single weak pair opens the window, and a strong preamble's first a
      // peak is placed at the edge clock, found with the weak pair alone.
      // Its offset is then swept sample by sample around that clock, because
      // the strong preamble's energy and the noise can move the edge clock.
      // With +edge=open the preamble is at -7.4 dB per sample, so that its a
      // peak stays under four times the weak candidate.
      "grow_edge": begin
        string  edge_name;
        longint start;
        longint edge_offset;
        int     weak_frame;
        int     strong_frame;
        int     hits;
        int     peak_hits;
        int     waited;
        real    amp;
        max_cycles  = 400000;
        noise_sigma = 1.0;
        peak_hits   = 0;
        if (!$value$plusargs("edge=%s", edge_name)) edge_name = "close";
        case (edge_name)
          "failed": edge_kind = EDGE_FAILED;
          "open":   edge_kind = EDGE_OPEN;
          default:  edge_kind = EDGE_CLOSE;
        endcase
        amp = (edge_kind == EDGE_OPEN) ? EDGE_MID_AMP : EDGE_STRONG_AMP;
        wait_clocks(1200);

        // Edge clock of the weak pair alone
        start = start_after(300);
        start = start - start % LANES;
        add_frame(start, 0.0, 0.0, EDGE_WEAK_AMP, 1, -1);
        frames[0].chips = new[2 * GOLAY_LEN] (frames[0].chips);
        waited = 0;
        while (edge_clocks.size() == 0 && waited < 3 * PAIR_SAMPLES / LANES) begin
          @(posedge clk);
          waited++;
        end
        check(edge_clocks.size() == 1 && edge_hits == 0, $sformatf(
              "the weak pair alone gave %0d edge clocks and %0d samples over four times",
              edge_clocks.size(), edge_hits));
        if (edge_clocks.size() == 0) edge_bases.push_back(start);
        edge_offset = edge_bases[0] - start;
        $display("weak pair from %0d: edge clock holds samples from %0d on", start, edge_bases[0]);
        wait_clocks(PAIR_SAMPLES / LANES);
        frames[0].active = 1'b0;

        for (int shift = -EDGE_SPAN; shift <= EDGE_SPAN; shift++) begin
          clear_frame_record();
          @(negedge clk);
          rx_cmd.abort = 1'b1;
          @(negedge clk);
          rx_cmd.abort = 1'b0;
          wait_clocks(1200);
          start = start_after(300);
          start = start - start % LANES;
          weak_frame = num_frames;
          add_frame(start, 0.0, 0.0, EDGE_WEAK_AMP, 1, -1);
          frames[weak_frame].chips = new[2 * GOLAY_LEN] (frames[weak_frame].chips);
          strong_frame = num_frames;
          add_frame(start + edge_offset - 2 * (GOLAY_LEN - 1) + shift, EDGE_DELAY, 0.0, amp, 16,
                    -1);
          frame_under_test = strong_frame;
          hits = edge_hits;
          waited = 0;
          while (first_pair_k < 0 && waited < 6 * PAIR_SAMPLES / LANES) begin
            @(posedge clk);
            waited++;
          end
          if (edge_hits > hits && edge_kind == EDGE_OPEN) begin
            $display("shift %0d: sample %0d at the failed confirmation, a peak at %0.1f, first tracked pair k=%0d",
                     shift, edge_det_idx, expected_peak(strong_frame, 0), first_pair_k);
            if (fabs(real'(edge_det_idx) - expected_peak(strong_frame, 0) - 0.5) <= 1.0) begin
              peak_hits++;
            end
            check(first_pair_k == 2, $sformatf(
                  "shift %0d: expected the first tracked pair at k=2 (detected on pair 0), seen k=%0d",
                  shift, first_pair_k));
          end else if (edge_hits > hits) begin
            $display("shift %0d: strong a peak at %0.1f, first tracked pair k=%0d", shift,
                     expected_peak(strong_frame, 0), first_pair_k);
            check(fabs(real'(edge_idx) - expected_peak(strong_frame, 0) - 0.5) <= 1.0, $sformatf(
                  "shift %0d: sample %0d over four times the candidate, strong a peak at %0.1f",
                  shift, edge_idx, expected_peak(strong_frame, 0)));
            // Detected on pair 0 and confirmed on pair 1, so pair_num 1 is k = 2
            check(first_pair_k == 2, $sformatf(
                  "shift %0d: detected on the strong frame's pair 0, first tracked pair is k=%0d",
                  shift, first_pair_k));
          end
          frames[weak_frame].active   = 1'b0;
          frames[strong_frame].active = 1'b0;
          frame_under_test = -1;
        end
        if (edge_kind == EDGE_OPEN) begin
          $display("grow_edge open: %0d of %0d offsets left a detected sample in the edge clock, %0d on the a peak",
                   edge_hits, 2 * EDGE_SPAN + 1, peak_hits);
          check(peak_hits >= 1, "no offset put the a peak in the clock of the failed confirmation");
        end else begin
          $display("grow_edge %s: %0d of %0d offsets put the strong a peak in the edge clock",
                   edge_name, edge_hits, 2 * EDGE_SPAN + 1);
          check(edge_hits >= 1, "no offset put a sample over four times the candidate in the edge clock");
        end
      end

      default: fail($sformatf("unknown test %s", test_name));

    endcase

    wait_clocks(10);
    $display("%0d checks, %0d errors, %0d pairs", checks, errors, pair_count);
    if (errors == 0 && checks > 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
