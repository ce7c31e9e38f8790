// =============================================================================
// tb_rake.sv : unit testbench of mub_rake over a multipath channel
// =============================================================================

module tb_rake;

  import mub_pkg::*;
  import rake_frame_pkg::*;

  localparam real SAMPLE_GAIN = 2.5;
  localparam int MAX_FRAMES = 4;

  // ---------------------------------------------------------------------------
  // Clock, reset and DUT
  // ---------------------------------------------------------------------------
  logic         clk = 1'b0;
  logic         rst_n;
  mub_cfg_s     cfg;
  mub_rx_cmd_s  rx_cmd;
  mub_smp_s     smp;
  mub_tl_s      tl;
  mub_fingers_s fingers;
  mub_rxhdr_s   rxhdr;
  mub_sym_s     sym;

  always #1.5 clk = !clk;

  // Reset is held while reset_hold counts down, from the start and once in
  // the reset case
  initial rst_n = 1'b0;

  mub_rake u_dut (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_cfg    (cfg),
      .i_rx_cmd (rx_cmd),
      .i_smp    (smp),
      .i_tl     (tl),
      .i_fingers(fingers),
      .i_rxhdr  (rxhdr),
      .o_sym    (sym)
  );

  // ---------------------------------------------------------------------------
  // Test state
  // ---------------------------------------------------------------------------
  rake_frame frames         [         $];
  string     test_case;
  int        seed;
  bit        verbose;
  int        errors;
  longint    cycle;
  longint    base_idx;
  longint    watchdog;
  int        check_from;
  int        skip_from;
  int        skip_to;
  int        skips;
  int        repeats;
  int        min_skips;
  int        min_repeats;
  bit        need_overlap;
  bit        overlapped;
  real       dc_re;
  real       dc_im;
  real       dc_gain_limit;
  real       dc_gain_max;
  bit        dither_on;
  int        slip_sign;
  bit        plan_on;
  int        plan_blocks    [$];
  int        plan_dirs      [$];
  int        slip_gap;

  // Monitor state
  int        frame_now;
  int        block_now;
  int        pos_now;
  int        blocks_seen    [MAX_FRAMES];
  real       err_sq         [MAX_FRAMES];
  real       err_max        [MAX_FRAMES];
  int        err_count      [MAX_FRAMES];
  bit        draining;
  bit        quiet;
  bit        ended          [MAX_FRAMES];
  mub_sym_s  block_syms     [        12];

  // Pending host actions raised by the monitor
  bit        send_hdr;
  bit        send_abort;
  bit        send_stop;
  longint    hdr_end;
  int        reset_hold = 5;

  function automatic void fail(string msg);
    $display("ERROR @%0d: %s", cycle, msg);
    errors++;
  endfunction

  // ---------------------------------------------------------------------------
  // Cases
  // ---------------------------------------------------------------------------
  // Error limits in DAC steps, set above the floor that rake_floor.py prints
  // for an ideal combiner on the same channel. The floor is 0.54 rms and 2.0
  // peak for three paths, 0.74 and 6.5 with 100 ppm of drift (an interfering
  // path whose sample crosses a chip edge inside a block loses its partial
  // orthogonality), and 1.19 and 3.6 with the late 600-sample path.
  function automatic void add_three_paths(rake_frame fr);
    fr.paths     = 3;
    fr.delay     = '{0, -6, 11};
    fr.gain_re   = '{1.0, 0.5 * $cos(1.0), 0.6 * $cos(-2.0)};
    fr.gain_im   = '{0.0, 0.5 * $sin(1.0), 0.6 * $sin(-2.0)};
    fr.rms_limit = 1.0;
    fr.max_limit = 3.0;
  endfunction

  // Band-limited channel at -40 ppm with a weak path 700 samples late. The
  // paths are not orthogonal after despreading, so the limits are those of
  // the late-path channel rather than of one path.
  function automatic void set_late_path(rake_frame fr);
    fr.smooth     = 1;
    fr.delay_frac = 0.3;
    fr.paths      = 2;
    fr.delay      = '{0, 700, 0};
    fr.gain_re    = '{1.0, 0.1 * $cos(1.0), 0.0};
    fr.gain_im    = '{0.0, 0.1 * $sin(1.0), 0.0};
    fr.drift_tl   = -40.0e-6;
    fr.rms_limit  = 1.3;
    fr.max_limit  = 5.0;
  endfunction

  function automatic void set_three_tap(rake_frame fr, real frac);
    fr.gauss      = 1;
    fr.delay_frac = frac;
    fr.paths      = 3;
    fr.delay      = '{0, 3, 8};
    fr.gain_re    = '{1.0, 0.7079 * $cos(1.0), 0.5012 * $cos(-2.0)};
    fr.gain_im    = '{0.0, 0.7079 * $sin(1.0), 0.5012 * $sin(-2.0)};
  endfunction

  // One band-limited path, weak fingers 256 samples ahead of the tracked
  // path and 767 behind it, and the drift accumulator started at
  // (m - 32) / 64 sample plus the remainder of the motion to the header,
  // rounded to 1/64 sample, which is up to 1/128 sample either way. The
  // rate is fixed, so the slips are planned from it: a slip for block b is
  // decided at the start of block b - 1, where the accumulator holds the
  // offset at the middle of block b, and only in the direction of the rate.
  // The result is 0 when a decision comes within 10^-3 sample of half a
  // sample, where the plan cannot tell the block.
  function automatic bit set_edge_path(rake_frame fr, real drift, int m, output real phase);
    longint rate;
    longint motion;
    longint lead;
    int     shift;
    real    step;
    int     grid;
    fr.smooth       = 1;
    fr.delay_frac   = 0.3;
    fr.drift_tl     = drift;
    fr.edge_fingers = 1;
    fr.rms_limit    = 1.3;
    fr.max_limit    = 5.0;
    rate   = longint'($rtoi(drift * 68719476736.0)) >>> 6;
    motion = 1794 * rate;
    lead   = (motion + (64'sd1 <<< 23)) >>> 24;
    shift  = int'((longint'(m) - 32 - lead) % 64);
    if (shift < -32) shift += 64;
    if (shift > 31) shift -= 64;
    fr.tap_shift = shift;
    phase = real'(m - 32) / 64.0 + real'(motion - (lead <<< 24)) / 1073741824.0;
    step  = real'(rate) / 1073741824.0;
    $display("%s: rate %0d x 2^-30, start %.5f sample", fr.name, rate, phase);
    plan_on = 1;
    plan_blocks.delete();
    plan_dirs.delete();
    slip_sign = (rate > 0) ? 1 : (rate < 0) ? -1 : 0;
    grid = 0;
    for (int b = 2; b < fr.blocks; b++) begin
      real value;
      value = phase + 512.0 * real'(b - 1) * step - real'(grid);
      if (value > 0.5 - 1.0e-3 && value < 0.5 + 1.0e-3) return 0;
      if (value > -0.5 - 1.0e-3 && value < -0.5 + 1.0e-3) return 0;
      if (value >= 0.5 && rate >= 0) begin
        grid++;
        plan_blocks.push_back(b);
        plan_dirs.push_back(1);
      end else if (value < -0.5 && rate <= 0) begin
        grid--;
        plan_blocks.push_back(b);
        plan_dirs.push_back(-1);
      end
    end
    return 1;
  endfunction

  task automatic setup_case();
    rake_frame fr;
    longint    at;
    check_from = 0;
    skip_from = -1;
    skip_to = -1;
    min_skips = 0;
    min_repeats = 0;
    need_overlap = 0;
    overlapped = 0;
    dc_re = 0.0;
    dc_im = 0.0;
    dc_gain_limit = 0.0;
    dc_gain_max = 0.0;
    dither_on = 0;
    slip_sign = 0;
    plan_on = 0;
    case (test_case)
      // +42,663 x 2^-30 sample per sample with the accumulator starting at
      // -0.507 sample, beyond half a sample against the rate. The path comes
      // back inside within the first block, so no repeat may be taken, and
      // the skips at blocks 51 and 100 must reach every finger.
      "slip_reverse": begin
        real start;
        fr = new("slip_reverse", 120, 64'd40000);
        void'(set_edge_path(fr, 42663.0 / 1073741824.0, 0, start));
        frames.push_back(fr);
        min_skips = 2;
      end
      // +6 ppm with the accumulator starting at -0.505 sample, still past
      // half a sample at the start of block 1, where the rate points back
      // inside, so no slip at all
      "slip_hold": begin
        real start;
        fr = new("slip_hold", 100, 64'd40000);
        void'(set_edge_path(fr, 6.0e-6, 0, start));
        frames.push_back(fr);
      end
      // Rates of 5 to 95 ppm either way, with the accumulator starting
      // within 1/64 sample of either half sample. Every other draw starts
      // beyond -1/2 sample against a positive rate, as slip_reverse does.
      "slip_edges": begin
        int  m;
        real ppm;
        bit  against;
        real start;
        fr = new("slip_edges", 100, 64'd40000);
        against = ($urandom_range(1) == 1);
        do begin
          ppm = real'($urandom_range(950, 50)) / 10.0;
          if (!against && $urandom_range(1) == 1) ppm = -ppm;
          case ($urandom_range(3))
            0:       m = 0;
            1:       m = 1;
            2:       m = 62;
            default: m = 63;
          endcase
          if (against) m = 0;
        end while (!set_edge_path(fr, ppm * 1.0e-6, m, start) || (against && start >= -0.5));
        frames.push_back(fr);
      end
      // The SFD's drift is +14 ppm but the path's -14 ppm, which the pilot
      // loop finds through the carrier, so the rate turns over the first
      // blocks while the accumulator starts beyond -1/2 sample. Plusargs set
      // the start and the two rates, and slip_gap asks for two slips at most
      // that many blocks apart, which the finger on bin 1023 must then hold
      // at once.
      "slip_turn": begin
        real start;
        int  m;
        real ppm_sfd;
        real ppm_path;
        if (!$value$plusargs("turn_m=%d", m)) m = 0;
        if (!$value$plusargs("turn_sfd=%f", ppm_sfd)) ppm_sfd = 14.0;
        if (!$value$plusargs("turn_path=%f", ppm_path)) ppm_path = -14.0;
        fr = new("slip_turn", 120, 64'd40000);
        void'(set_edge_path(fr, ppm_sfd * 1.0e-6, m, start));
        fr.freq   = (ppm_sfd - ppm_path) * 1.0e-6 * real'(fr.ratio2) / 2.0;
        fr.phase0 = 0.4;
        frames.push_back(fr);
        plan_on     = 0;
        slip_sign   = 0;
        check_from  = 40;
        min_repeats = 1;
      end
      // One path, +100 ppm, across the index wrap
      "single": begin
        fr          = new("single", 48, (64'd1 << 34) - 9000);
        fr.drift_tl = 100.0e-6;
        fr.freq     = 1.0 / 360.0 / 512.0;
        fr.phase0   = 2.1;
        frames.push_back(fr);
        min_skips = 1;
      end
      // A constant offset of a tenth of a pilot sample on every sample, as a
      // DC estimate held from the preamble leaves it, with the carrier
      // turning 5 degrees per block against it. It falls on pilot 0 alone,
      // and the amplitude and phase references must not follow it. The
      // samples are dithered, because a held pilot chip is otherwise rounded
      // the same way in all 16 rows, and the offset then moves the pilots'
      // rounding by up to 2 % of a block.
      "dc_offset": begin
        fr            = new("dc_offset", 64, 64'd40000);
        fr.drift_tl   = 40.0e-6;
        fr.freq       = 5.0 / 360.0 / 512.0;
        fr.phase0     = 0.3;
        frames.push_back(fr);
        dc_re         = 2.0;
        dc_im         = -1.5;
        dc_gain_limit = 0.005;
        dither_on     = 1;
        check_from    = 24;
      end
      // Estimate with no pair: no finger sent, one path on the tracked bin
      "no_pair": begin
        fr          = new("no_pair", 30, 64'd40000);
        fr.drift_tl = 40.0e-6;
        fr.no_pair  = 1;
        frames.push_back(fr);
      end
      // Tracked position across a sample boundary between the estimate and
      // the SFD, so that tl.sfd_idx is one off the estimate's grid, down
      // and then up
      "frac_flip": begin
        fr             = new("flip_down", 24, 64'd40000);
        fr.plateau_bin = 256;
        fr.frac_start  = 1;
        fr.frac_sfd    = 62;
        fr.sfd_shift   = -1;
        frames.push_back(fr);
        fr            = new("flip_up", 24, 64'd40000 + 24 * 512 + 12000);
        fr.frac_start = 62;
        fr.frac_sfd   = 1;
        fr.sfd_shift  = 1;
        frames.push_back(fr);
      end
      // Band-limited channel, -40 ppm, eight estimate pairs while the
      // tracked position still settles (0.2 sample late at the first pair).
      // The slips must come when the path is half a sample off the taps'
      // centre, or the combined gain steps at each slip.
      "slip_center": begin
        fr            = new("slip_center", 120, 64'd100000);
        fr.smooth     = 1;
        fr.delay_frac = 0.3;
        fr.drift_tl   = -40.0e-6;
        fr.est_pairs  = 8;
        fr.sfd_pair   = 14;
        fr.est_bias   = 0.2;
        fr.bias_pairs = 8;
        fr.rms_limit  = 0.3;
        fr.max_limit  = 1.2;
        frames.push_back(fr);
        min_repeats = 2;
      end
      // Estimates cut short by the SFD at +40 ppm: at pair 5 of an N_cir of
      // 100 (64 after clamping), so that two folded groups count, with the
      // tracked position settling from 0.5 sample early over two pairs so
      // that the estimate steps its bins, and at pair 2, so that the open
      // group counts
      "short_estimate": begin
        fr            = new("short_est", 48, 64'd60000);
        fr.smooth     = 1;
        fr.delay_frac = 0.7;
        fr.drift_tl   = 40.0e-6;
        fr.est_pairs  = 100;
        fr.sfd_pair   = 5;
        fr.est_bias   = -0.5;
        fr.bias_pairs = 2;
        fr.rms_limit  = 0.8;
        fr.max_limit  = 1.8;
        frames.push_back(fr);
        fr            = new("shortest_est", 48, 64'd60000 + 48 * 512 + 20000);
        fr.smooth     = 1;
        fr.delay_frac = 0.2;
        fr.drift_tl   = 40.0e-6;
        fr.est_pairs  = 8;
        fr.sfd_pair   = 2;
        fr.rms_limit  = 0.8;
        fr.max_limit  = 1.8;
        frames.push_back(fr);
        min_skips = 1;
      end
      // A path 700 samples after the tracked one, and the tracked path
      // already 33/64 sample off its taps 768 samples into the header (28/64
      // at the SFD pair), so that a slip is due before that path's finger
      // starts
      "late_finger": begin
        fr = new("late_finger", 64, 64'd40000);
        set_late_path(fr);
        fr.tap_shift = -28;
        frames.push_back(fr);
        min_repeats = 1;
      end
      // As late_finger, with the tracked path just inside half a sample, so
      // that the first slip is scheduled while the late finger waits
      "late_finger_wait": begin
        fr = new("late_finger_wait", 64, 64'd40000);
        set_late_path(fr);
        fr.tap_shift = -27;
        frames.push_back(fr);
        min_repeats = 2;
      end
      // Three paths of 0, -3 and -6 dB at 0, 3 and 8 samples through the
      // Gaussian low-pass, 0.3 sample past the grid, so that the taps are not
      // symmetric about their centre, at +40 ppm over 240 blocks (four or
      // five skips). Every block is checked against the combining model.
      "slip_gain": begin
        fr = new("slip_gain", 240, 64'd100000);
        set_three_tap(fr, 0.3);
        fr.drift_tl = 40.0e-6;
        frames.push_back(fr);
        min_skips = 4;
      end
      // As slip_gain, 0.7 sample past the grid at -40 ppm (repeats)
      "slip_gain_repeat": begin
        fr = new("slip_gain_repeat", 240, 64'd100000);
        set_three_tap(fr, 0.7);
        fr.drift_tl = -40.0e-6;
        frames.push_back(fr);
        min_repeats = 4;
      end
      // Three paths and 13 weak fingers on empty bins, -100 ppm
      "multipath": begin
        fr = new("multipath", 48, 64'd40000);
        add_three_paths(fr);
        fr.extra_fingers = 13;
        fr.ratio2        = 6;
        fr.drift_tl      = -100.0e-6;
        fr.freq          = -1.0 / 360.0 / 512.0;
        fr.phase0        = -0.7;
        fr.t_fingers     = fr.sfd_idx + 900;
        fr.max_limit     = 8.0;
        frames.push_back(fr);
        min_repeats = 1;
      end
      // Drift known only through the carrier: the pilot loop must close it.
      // The gain falls by 30 % over the frame, and a step of 40 degrees and
      // -4 degrees per block at block 64 must have settled by block 96.
      "loop": begin
        fr                  = new("loop", 128, 64'd40000);
        fr.ratio2           = 6;
        fr.drift_tl         = 0.0;
        fr.freq             = 20.0 / 360.0 / 512.0;
        fr.phase0           = 0.4;
        fr.phase_step       = 40.0 / 180.0 * PI;
        fr.phase_step_block = 64;
        fr.freq_step        = -4.0 / 360.0 / 512.0;
        fr.gain_end         = 0.7;
        frames.push_back(fr);
        check_from = 40;
        skip_from = 64;
        skip_to = 96;
        min_repeats = 1;
      end
      // Abort in the middle of a block, then a clean frame
      "abort": begin
        fr                    = new("aborted", 30, 64'd40000);
        fr.drift_tl           = 60.0e-6;
        fr.abort_after_blocks = 12;
        frames.push_back(fr);
        fr = new("after_abort", 20, 64'd40000 + 30 * 512 + 12000);
        add_three_paths(fr);
        frames.push_back(fr);
      end
      // Header error stop, then a clean frame
      "stop": begin
        fr = new("stopped", 30, 64'd40000);
        fr.stop_after_blocks = 9;
        frames.push_back(fr);
        fr = new("after_stop", 20, 64'd40000 + 30 * 512 + 12000);
        frames.push_back(fr);
      end
      // Reset in the middle of a block, then a clean three-path frame
      "reset": begin
        fr                    = new("reset", 30, 64'd40000);
        fr.drift_tl           = -60.0e-6;
        fr.reset_after_blocks = 11;
        frames.push_back(fr);
        fr = new("after_reset", 20, 64'd40000 + 30 * 512 + 12000);
        add_three_paths(fr);
        frames.push_back(fr);
      end
      // SFD and fingers with no open frame, after reset, after tl.abort and
      // after rx_cmd.abort. None may start a frame, and a clean frame follows.
      "stray": begin
        at               = 64'd40000;
        fr               = new("unopened", 8, at);
        fr.t_frame_start = -1;
        fr.silent        = 1;
        frames.push_back(fr);

        at            = at + 8 * 512 + 12000;
        fr            = new("tl_abort", 8, at);
        fr.t_tl_abort = fr.t_frame_start + 3000;
        fr.silent     = 1;
        frames.push_back(fr);

        at             = at + 8 * 512 + 12000;
        fr             = new("cmd_abort", 8, at);
        fr.t_cmd_abort = fr.t_frame_start + 3000;
        fr.silent      = 1;
        frames.push_back(fr);

        at = at + 8 * 512 + 12000;
        fr = new("after_stray", 20, at);
        add_three_paths(fr);
        frames.push_back(fr);
      end
      // An STS frame with its SFD and fingers is not despread, and a clean
      // frame follows
      "sts": begin
        fr        = new("sts", 20, 64'd40000);
        fr.sts    = 1;
        fr.silent = 1;
        add_three_paths(fr);
        frames.push_back(fr);
        fr = new("after_sts", 20, 64'd40000 + 20 * 512 + 12000);
        add_three_paths(fr);
        frames.push_back(fr);
      end
      // Next frame acquired while the first drains
      "back_to_back": begin
        fr = new("first", 24, 64'd40000);
        add_three_paths(fr);
        fr.delay     = '{0, -6, 600};
        fr.gain_re   = '{1.0, 0.5 * $cos(1.0), 0.2 * $cos(-2.0)};
        fr.gain_im   = '{0.0, 0.5 * $sin(1.0), 0.2 * $sin(-2.0)};
        fr.rms_limit = 1.6;
        fr.max_limit = 5.0;
        fr.drift_tl  = -80.0e-6;
        frames.push_back(fr);
        fr = new("second", 24, frames[0].last_idx() + 2000);
        add_three_paths(fr);
        fr.drift_tl      = 80.0e-6;
        fr.max_limit     = 8.0;
        fr.t_frame_start = frames[0].last_idx() + 1100;
        fr.pre_samples   = 1000;
        fr.t_fingers     = fr.sfd_idx + 650;
        frames.push_back(fr);
        need_overlap = 1;
      end
      default: begin
        $display("unknown case %s", test_case);
        $fatal(1, "TEST FAILED");
      end
    endcase
    foreach (frames[f]) frames[f].build();
  endtask

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  function automatic logic [SIDX_W-1:0] wrap_idx(longint idx);
    return SIDX_W'(idx % IDX_MOD);
  endfunction

  function automatic logic signed [FE_W-1:0] quantize(real x, real offset);
    int  v;
    real y;
    y = x * SAMPLE_GAIN + offset;
    v = $rtoi(y + ((y >= 0.0) ? 0.5 : -0.5));
    if (v > 127) v = 127;
    if (v < -127) v = -127;
    return FE_W'(v);
  endfunction

  // Uniform in -1/2 to 1/2 front-end step, fixed per sample and rail
  function automatic real dither(longint idx, int rail);
    longint unsigned h;
    if (!dither_on) return 0.0;
    h = (longint'(idx) * 64'd2654435761 + longint'(rail) * 64'd40503) ^ 64'h5bd1e995;
    h = (h * 64'd2246822519) >> 16;
    return real'(h & 64'hffff) / 65536.0 - 0.5;
  endfunction

  function automatic bit hit(longint t, longint idx);
    return t >= idx && t < idx + 3;
  endfunction

  always @(posedge clk) begin
    longint idx;
    idx = base_idx + 3 * cycle;
    cycle <= cycle + 1;

    rst_n <= (reset_hold == 0);
    if (reset_hold > 0) reset_hold--;

    smp.valid <= 1'b1;
    smp.idx   <= wrap_idx(idx);
    for (int k = 0; k < LANES; k++) begin
      real re;
      real im;
      real sum_re;
      real sum_im;
      sum_re = 0.0;
      sum_im = 0.0;
      foreach (frames[f]) begin
        if (frames[f].active_at(idx + k)) begin
          frames[f].rx_sample(idx + k, re, im);
          sum_re += re;
          sum_im += im;
        end
      end
      smp.s[k].re <= quantize(sum_re, dc_re + dither(idx + k, 0));
      smp.s[k].im <= quantize(sum_im, dc_im + dither(idx + k, 1));
    end

    tl.frame_start <= 1'b0;
    tl.pair        <= 1'b0;
    tl.est_start   <= 1'b0;
    tl.sfd         <= 1'b0;
    tl.abort       <= 1'b0;
    fingers.valid  <= 1'b0;
    foreach (frames[f]) begin
      if (hit(frames[f].t_frame_start, idx)) begin
        tl.frame_start     <= 1'b1;
        tl.peak_frac       <= 6'(frames[f].frac_start);
        cfg.carrier_ratio2 <= 5'(frames[f].ratio2);
        cfg.n_cir          <= 7'(frames[f].est_pairs);
        cfg.sts_mode       <= frames[f].sts;
      end
      for (int n = 0; n < frames[f].pair_time.size(); n++) begin
        if (hit(frames[f].pair_time[n], idx)) begin
          tl.pair       <= 1'b1;
          tl.pair_num   <= 8'(n);
          tl.est_start  <= (n == 0);
          tl.peak_frac  <= 6'(frames[f].pair_frac[n]);
          tl.sign_valid <= 1'b1;
          tl.sign_neg   <= (n > frames[f].sfd_pair - 3) && (n > frames[f].est_pairs);
        end
      end
      if (hit(frames[f].t_sfd, idx)) begin
        // the DUT still drains the previous frame when this one's SFD comes
        if (f > 0 && u_dut.run_active) overlapped = 1;
        tl.sfd       <= 1'b1;
        tl.sfd_idx   <= wrap_idx(frames[f].sfd_idx + frames[f].sfd_shift);
        tl.peak_frac <= 6'(frames[f].frac_sfd);
        tl.drift     <= DRIFT_W'($rtoi(frames[f].drift_tl * 68719476736.0));
      end
      if (hit(frames[f].t_tl_abort, idx)) tl.abort <= 1'b1;
      if (hit(frames[f].t_cmd_abort, idx)) send_abort = 1'b1;
      if (hit(frames[f].t_fingers, idx)) begin
        fingers.valid <= 1'b1;
        for (int n = 0; n < FINGER_SLOTS; n++) begin
          fingers.used[n]     <= frames[f].used[n];
          fingers.f[n].bin    <= 10'(frames[f].bin[n]);
          fingers.f[n].tap.re <= TAP_W'(frames[f].tap_re[n]);
          fingers.f[n].tap.im <= TAP_W'(frames[f].tap_im[n]);
        end
      end
    end

    // Requests from the monitor are taken once, in this clock or the next
    rxhdr.valid   <= send_hdr;
    rxhdr.end_idx <= wrap_idx(hdr_end);
    rxhdr.stop    <= send_stop;
    rx_cmd.abort  <= send_abort;
    send_hdr   = 1'b0;
    send_stop  = 1'b0;
    send_abort = 1'b0;

    if (cycle > watchdog) begin
      fail("cycle watchdog expired");
      finish_test();
    end
  end

  // ---------------------------------------------------------------------------
  // Combining model
  // ---------------------------------------------------------------------------
  // The model takes the path's offset at each block's middle from the
  // channel's drift and slips where it passes half a sample, as the RAKE
  // description (sections 4.1 and 6.1) gives them. The despread symbols
  // come from the same quantized samples that the DUT receives, and the
  // output scale is 2 per unit weight and front-end unit. The DUT knows the
  // offset only to half a step of tl.peak_frac and of its 2^-8 sample table
  // (OFFSET_STEP / 2).
  localparam real OFFSET_STEP = 1.0 / 64.0 + 1.0 / 256.0;
  localparam real SLIP_STEP = 1.0 / 128.0;
  localparam real ROUND_MARGIN = 0.001;
  localparam real AMP_LIMIT = 0.04;
  localparam real LAG_LIMIT = 1.0;
  localparam int LAG_FROM = 8;

  int  cache_re    [longint];
  int  cache_im    [longint];
  int  model_slips;
  int  model_slip_count;
  real gain_err_max;
  real amp_err_max;
  real step_max;
  real step_bound;
  real model_sq;
  real model_max;
  real model_gain [1024];
  real amp_errors [1024];

  function automatic void rx_quantized(longint idx, output int re, output int im);
    if (!cache_re.exists(idx)) begin
      real sum_re;
      real sum_im;
      sum_re = 0.0;
      sum_im = 0.0;
      foreach (frames[f]) begin
        if (frames[f].active_at(idx)) begin
          real x_re;
          real x_im;
          frames[f].rx_sample(idx, x_re, x_im);
          sum_re += x_re;
          sum_im += x_im;
        end
      end
      cache_re[idx] = quantize(sum_re, dc_re + dither(idx, 0));
      cache_im[idx] = quantize(sum_im, dc_im + dither(idx, 1));
    end
    re = cache_re[idx];
    im = cache_im[idx];
  endfunction

  // Offset of the path from its taps at the middle of block b, in samples
  function automatic real block_offset(rake_frame fr, int b);
    real    pos;
    longint q;
    pos = fr.pair_pos(0);
    q   = longint'($floor(64.0 * pos + 0.5));
    return pos - real'(q) / 64.0 + (1026.0 + 512.0 * b + 256.0) * fr.drift_true;
  endfunction

  // Slips before block b: blocks 0 and 1 share the first grid
  function automatic int block_slips(rake_frame fr, int b);
    return int'($floor(block_offset(fr, (b < 1) ? 1 : b) + 0.5));
  endfunction

  function automatic int neighbour(rake_frame fr, int f, int side);
    for (int g = 0; g < FINGER_SLOTS; g++) begin
      if (fr.used[g] && fr.bin[g] == fr.bin[f] + side) return g;
    end
    return -1;
  endfunction

  // Combined block b (output scale) on the grid of the given slip count,
  // with the pilot sum of the edge fingers' terms for the slip bound and
  // of each weight's motion for the offset's rounding
  function automatic void model_block(rake_frame fr, int b, int slips, output real c_re[16],
                                      output real c_im[16], output real edge_sum,
                                      output real move_sum);
    real    offset;
    longint q;
    longint base;
    offset   = block_offset(fr, b) - real'(slips);
    q        = longint'($floor(64.0 * fr.pair_pos(0) + 0.5));
    base     = (q >>> 6) + 1026 + slips + 512 * longint'(b);
    edge_sum = 0.0;
    move_sum = 0.0;
    for (int m = 0; m < 16; m++) begin
      c_re[m] = 0.0;
      c_im[m] = 0.0;
    end
    for (int f = 0; f < FINGER_SLOTS; f++) begin
      int  early;
      int  late;
      int  side;
      real h_re;
      real h_im;
      real n_re;
      real n_im;
      real w_re;
      real w_im;
      real y_re     [16];
      real y_im     [16];
      real pilot_mag;
      if (!fr.used[f]) continue;
      early = neighbour(fr, f, -1);
      late  = neighbour(fr, f, 1);
      side  = (offset >= 0.0) ? early : late;
      h_re  = real'(fr.tap_re[f]) / 16384.0;
      h_im  = real'(fr.tap_im[f]) / 16384.0;
      if (early < 0 && late < 0) begin
        n_re = h_re;
        n_im = h_im;
      end else if (side < 0) begin
        n_re = -h_re;
        n_im = -h_im;
      end else begin
        n_re = real'(fr.tap_re[side]) / 16384.0;
        n_im = real'(fr.tap_im[side]) / 16384.0;
      end
      w_re = h_re + ((offset < 0.0) ? -offset : offset) * (n_re - h_re);
      w_im = h_im + ((offset < 0.0) ? -offset : offset) * (n_im - h_im);
      for (int m = 0; m < 16; m++) begin
        y_re[m] = 0.0;
        y_im[m] = 0.0;
        for (int j = 0; j < 16; j++) begin
          int r_re;
          int r_im;
          int sign;
          sign = ($countones(j & m) % 2 == 1) ? -1 : 1;
          rx_quantized(base + 2 * (16 * j + m) + fr.bin[f] - 256, r_re, r_im);
          y_re[m] += sign * r_re;
          y_im[m] += sign * r_im;
        end
        c_re[m] += 2.0 * (w_re * y_re[m] + w_im * y_im[m]);
        c_im[m] += 2.0 * (w_re * y_im[m] - w_im * y_re[m]);
      end
      pilot_mag = 2.0 * $sqrt((y_re[0] - y_re[4] + y_re[8] - y_re[12]) ** 2 +
                              (y_im[0] - y_im[4] + y_im[8] - y_im[12]) ** 2);
      move_sum += $sqrt((n_re - h_re) ** 2 + (n_im - h_im) ** 2) * pilot_mag;
      if ((early < 0) != (late < 0)) edge_sum += $sqrt(h_re ** 2 + h_im ** 2) * pilot_mag;
    end
  endfunction

  // Least-squares gain of 12 data symbols against those sent
  function automatic real ls_gain(rake_frame fr, int b, real y_re[12], real y_im[12]);
    real num_re;
    real num_im;
    real den;
    num_re = 0.0;
    num_im = 0.0;
    den    = 0.0;
    for (int n = 0; n < 12; n++) begin
      int m;
      m = DATA_POS[n];
      num_re += fr.q_re[b][m] * y_re[n] + fr.q_im[b][m] * y_im[n];
      num_im += fr.q_re[b][m] * y_im[n] - fr.q_im[b][m] * y_re[n];
      den    += fr.q_re[b][m] ** 2 + fr.q_im[b][m] ** 2;
    end
    return $sqrt(num_re ** 2 + num_im ** 2) / den;
  endfunction

  // Gain of the DUT's block against the model's, the amplitude reference
  // against the DUT's gain, and at a slip the model's gain on both grids
  function automatic void check_model(rake_frame fr, int b);
    real c_re     [16];
    real c_im     [16];
    real e_re     [12];
    real e_im     [12];
    real d_re     [12];
    real d_im     [12];
    real edge_sum;
    real move_sum;
    real pilot_re;
    real pilot_im;
    real pilot_mag;
    real gain_model;
    real gain_dut;
    real gain_err;
    real gain_bound;
    real amp_err;
    int  slips;
    slips = block_slips(fr, b);
    model_block(fr, b, slips, c_re, c_im, edge_sum, move_sum);
    pilot_re  = c_re[0] - c_re[4] + c_re[8] - c_re[12];
    pilot_im  = c_im[0] - c_im[4] + c_im[8] - c_im[12];
    pilot_mag = $sqrt(pilot_re ** 2 + pilot_im ** 2);
    for (int n = 0; n < 12; n++) begin
      int m;
      m       = DATA_POS[n];
      // model symbols turned back by their own pilots' phase
      e_re[n] = (c_re[m] * pilot_re + c_im[m] * pilot_im) / pilot_mag;
      e_im[n] = (c_im[m] * pilot_re - c_re[m] * pilot_im) / pilot_mag;
      d_re[n] = real'(block_syms[n].re);
      d_im[n] = real'(block_syms[n].im);
    end
    gain_model = ls_gain(fr, b, e_re, e_im);
    gain_dut   = ls_gain(fr, b, d_re, d_im);
    if (b < 1024) model_gain[b] = gain_model;
    gain_err   = gain_dut / gain_model - 1.0;
    gain_bound = 0.5 * OFFSET_STEP * move_sum / pilot_mag + ROUND_MARGIN;
    amp_err    = real'(block_syms[0].amp) / (10.0 * gain_dut) - 1.0;
    if (b < 1024) amp_errors[b] = amp_err;

    // Model symbols scaled and turned by their least-squares gain against
    // the symbols sent: the channel's own error floor
    begin
      real g_re;
      real g_im;
      real g_sq;
      real den;
      g_re = 0.0;
      g_im = 0.0;
      den  = 0.0;
      for (int n = 0; n < 12; n++) begin
        int m;
        m = DATA_POS[n];
        g_re += fr.q_re[b][m] * c_re[m] + fr.q_im[b][m] * c_im[m];
        g_im += fr.q_re[b][m] * c_im[m] - fr.q_im[b][m] * c_re[m];
        den  += fr.q_re[b][m] ** 2 + fr.q_im[b][m] ** 2;
      end
      g_re /= den;
      g_im /= den;
      g_sq = g_re ** 2 + g_im ** 2;
      for (int n = 0; n < 12; n++) begin
        real err;
        int  m;
        m   = DATA_POS[n];
        err = $sqrt(((c_re[m] * g_re + c_im[m] * g_im) / g_sq - fr.q_re[b][m]) ** 2 +
                    ((c_im[m] * g_re - c_re[m] * g_im) / g_sq - fr.q_im[b][m]) ** 2);
        model_sq += err * err;
        if (err > model_max) model_max = err;
      end
    end

    if ((gain_err < 0.0 ? -gain_err : gain_err) > gain_err_max)
      gain_err_max = (gain_err < 0.0) ? -gain_err : gain_err;
    if ((amp_err < 0.0 ? -amp_err : amp_err) > amp_err_max)
      amp_err_max = (amp_err < 0.0) ? -amp_err : amp_err;
    if (gain_err > gain_bound || gain_err < -gain_bound)
      fail($sformatf("%s block %0d: gain %.4f off the model, bound %.4f", fr.name, b, gain_err,
                     gain_bound));
    if (amp_err > AMP_LIMIT || amp_err < -AMP_LIMIT)
      fail($sformatf("%s block %0d: amplitude %.4f off the gain", fr.name, b, amp_err));

    // The slip itself, on the model alone: the same block on the grid
    // before and after it
    if (b > 1 && slips != model_slips) begin
      real p_re     [16];
      real p_im     [16];
      real pre_edge;
      real pre_move;
      real pre_mag;
      real step;
      real bound;
      real rate;
      model_block(fr, b, model_slips, p_re, p_im, pre_edge, pre_move);
      pre_mag = $sqrt((p_re[0] - p_re[4] + p_re[8] - p_re[12]) ** 2 +
                      (p_im[0] - p_im[4] + p_im[8] - p_im[12]) ** 2);
      step    = pilot_mag / pre_mag - 1.0;
      rate    = (fr.drift_true < 0.0) ? -fr.drift_true : fr.drift_true;
      bound   = 2.0 * (512.0 * rate + SLIP_STEP) *
                ((edge_sum > pre_edge) ? edge_sum : pre_edge) / pre_mag;
      if ((step < 0.0 ? -step : step) > step_max) step_max = (step < 0.0) ? -step : step;
      if (bound > step_bound) step_bound = bound;
      if (verbose)
        $display("%s block %0d: slip, model gain step %.5f, bound %.5f", fr.name, b, step, bound);
      if (step > bound || step < -bound)
        fail($sformatf("%s block %0d: model gain steps by %.5f at a slip, bound %.5f", fr.name, b,
                       step, bound));
      model_slip_count++;
    end
    model_slips = slips;
    if (verbose)
      $display("%s block %0d: gain %.3f model %.3f (%.4f, bound %.4f), amp %0d (%.4f)", fr.name,
               b, gain_dut, gain_model, gain_err, gain_bound, block_syms[0].amp, amp_err);
  endfunction

  // The amplitude's lag behind the gain in blocks, from the least-squares
  // fit of its error to the gain's relative slope per block. A reference
  // that lags L blocks is low by L times the slope. The slope is taken over
  // eight blocks, because the paths' interference moves each block's gain.
  function automatic void check_lag(rake_frame fr, int blocks);
    real num;
    real den;
    real lag;
    num = 0.0;
    den = 0.0;
    for (int b = LAG_FROM; b < blocks - 4 && b < 1020; b++) begin
      real slope;
      slope = (model_gain[b+4] - model_gain[b-4]) / (8.0 * model_gain[b]);
      num += amp_errors[b] * slope;
      den += slope * slope;
    end
    if (den == 0.0) begin
      fail($sformatf("%s: the gain never moved, so no lag could be fitted", fr.name));
      return;
    end
    lag = -num / den;
    $display("       amplitude lag behind the gain %.2f blocks", lag);
    if (lag > LAG_LIMIT || lag < -LAG_LIMIT)
      fail($sformatf("%s: amplitude lags the gain by %.2f blocks", fr.name, lag));
  endfunction

  // ---------------------------------------------------------------------------
  // Monitor
  // ---------------------------------------------------------------------------
  // Symbols are scaled back to DAC steps by 10 / amp (amp is the size of a
  // pilot) and compared with the symbols sent.
  // Least-squares gain of a block's symbols, scaled by the amplitude, against
  // the symbols sent: one for an exact amplitude reference
  function automatic real block_gain(rake_frame fr, int b);
    real num_re;
    real num_im;
    real den;
    num_re = 0.0;
    num_im = 0.0;
    den    = 0.0;
    for (int n = 0; n < 12; n++) begin
      real est_re;
      real est_im;
      int  m;
      m      = DATA_POS[n];
      est_re = 10.0 * real'(block_syms[n].re) / real'(block_syms[n].amp);
      est_im = 10.0 * real'(block_syms[n].im) / real'(block_syms[n].amp);
      num_re += fr.q_re[b][m] * est_re + fr.q_im[b][m] * est_im;
      num_im += fr.q_re[b][m] * est_im - fr.q_im[b][m] * est_re;
      den    += fr.q_re[b][m] ** 2 + fr.q_im[b][m] ** 2;
    end
    return $sqrt(num_re ** 2 + num_im ** 2) / den;
  endfunction

  // Distance of the complex least-squares gain of a block's scaled symbols
  // from one, which takes in both the amplitude and the phase reference
  function automatic real block_gain_error(rake_frame fr, int b);
    real num_re;
    real num_im;
    real den;
    num_re = 0.0;
    num_im = 0.0;
    den    = 0.0;
    for (int n = 0; n < 12; n++) begin
      real est_re;
      real est_im;
      int  m;
      m      = DATA_POS[n];
      est_re = 10.0 * real'(block_syms[n].re) / real'(block_syms[n].amp);
      est_im = 10.0 * real'(block_syms[n].im) / real'(block_syms[n].amp);
      num_re += fr.q_re[b][m] * est_re + fr.q_im[b][m] * est_im;
      num_im += fr.q_re[b][m] * est_im - fr.q_im[b][m] * est_re;
      den    += fr.q_re[b][m] ** 2 + fr.q_im[b][m] ** 2;
    end
    return $sqrt((num_re / den - 1.0) ** 2 + (num_im / den) ** 2);
  endfunction

  function automatic void check_block(rake_frame fr, int f, int b);
    real block_sq;
    block_sq = 0.0;
    for (int n = 0; n < 12; n++) begin
      real est_re;
      real est_im;
      real err;
      int  m;
      m = DATA_POS[n];
      if (block_syms[n].amp == 0) begin
        fail($sformatf("%s block %0d: amplitude reference is zero", fr.name, b));
        return;
      end
      est_re = 10.0 * real'(block_syms[n].re) / real'(block_syms[n].amp);
      est_im = 10.0 * real'(block_syms[n].im) / real'(block_syms[n].amp);
      err    = $sqrt((est_re - fr.q_re[b][m]) ** 2 + (est_im - fr.q_im[b][m]) ** 2);
      if (verbose && b < 3) begin
        $display("%s block %0d pos %0d: sent (%0d, %0d) got (%.2f, %.2f) raw (%0d, %0d) amp %0d",
                 fr.name, b, m, fr.q_re[b][m], fr.q_im[b][m], est_re, est_im, block_syms[n].re,
                 block_syms[n].im, block_syms[n].amp);
      end
      block_sq += err * err;
      if (b >= check_from && !(b >= skip_from && b < skip_to)) begin
        err_sq[f] += err * err;
        err_count[f]++;
        if (err > err_max[f]) err_max[f] = err;
      end
    end
    if (fr.gauss) check_model(fr, b);
    if (dc_gain_limit > 0.0 && b >= check_from) begin
      real gain_error;
      gain_error = block_gain_error(fr, b);
      if (gain_error > dc_gain_max) dc_gain_max = gain_error;
      if (gain_error > dc_gain_limit)
        fail($sformatf("%s block %0d: gain %.4f off one with a DC offset, limit %.4f", fr.name,
                       b, gain_error, dc_gain_limit));
    end
    if (verbose) $display("%s block %0d: rms error %.3f gain %.4f", fr.name, b, $sqrt(block_sq / 12.0),
                          block_gain(fr, b));
  endfunction

  function automatic void end_frame(int f);
    ended[f]  = 1;
    frame_now = f + 1;
    block_now = 0;
    pos_now   = 0;
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      if (u_dut.slip == 2'sd1) skips++;
      if (u_dut.slip == -2'sd1) repeats++;
      if (u_dut.slip != 0 && slip_sign != 0 && int'(u_dut.slip) != slip_sign)
        fail($sformatf("slip %0d against the rate", u_dut.slip));
    end
    if (rst_n && sym.valid) begin
      if (draining) begin
        // symbols of the ended frame until the DUT sees the abort or stop
      end else if (quiet) begin
        fail("symbol after abort or stop");
      end else if (frame_now >= frames.size()) begin
        fail("symbol after the last frame");
      end else if (frames[frame_now].silent) begin
        fail($sformatf("%s: symbol from a frame that is not open", frames[frame_now].name));
      end else begin
        rake_frame fr;
        fr = frames[frame_now];
        if (sym.first != (pos_now == 0)) begin
          fail(
              $sformatf(
              "%s block %0d: first flag %0b at position %0d", fr.name, block_now, sym.first, pos_now
              ));
        end
        block_syms[pos_now] = sym;
        pos_now++;
        if (pos_now == 12) begin
          check_block(fr, frame_now, block_now);
          pos_now = 0;
          block_now++;
          blocks_seen[frame_now] = block_now;
          if (block_now == fr.hdr_after_blocks) begin
            send_hdr = 1'b1;
            hdr_end  = fr.last_idx();
          end
          if (block_now == fr.blocks) end_frame(frame_now);
        end
        if (frame_now < frames.size() && !ended[frame_now] &&
            block_now == fr.abort_after_blocks && pos_now == 5) begin
          send_abort = 1'b1;
          draining   = 1;
          end_frame(frame_now);
        end
        if (frame_now < frames.size() && !ended[frame_now] &&
            block_now == fr.stop_after_blocks && pos_now == 3) begin
          send_stop = 1'b1;
          draining  = 1;
          end_frame(frame_now);
        end
        if (frame_now < frames.size() && !ended[frame_now] &&
            block_now == fr.reset_after_blocks && pos_now == 4) begin
          reset_hold = 20;
          draining   = 1;
          end_frame(frame_now);
        end
      end
    end

    if (frame_now < frames.size() && frames[frame_now].silent &&
        base_idx + 3 * cycle > frames[frame_now].last_idx() + 1100) begin
      end_frame(frame_now);
    end

    // An abort, stop or reset seen by the DUT at this edge allows no symbol
    // after it
    if (!rst_n || rx_cmd.abort || rxhdr.stop) begin
      draining = 0;
      quiet    = 1;
    end
    if (rst_n && quiet && frame_now < frames.size() &&
        base_idx + 3 * cycle >= frames[frame_now].t_sfd) begin
      quiet = 0;
    end
  end

  // ---------------------------------------------------------------------------
  // Finger lags
  // ---------------------------------------------------------------------------
  // A finger's next chip's sample index, less two samples per chip before it
  // and less its bin, moves only with the slips it has applied. In block j
  // of its own path it must equal the frame's common value plus the slips
  // that the tracked path took for blocks 0 to j. The tracked path's slips
  // are placed by counting its block starts. A finger's value may change
  // only where its next chip is chip 0 or 1 of a block, because a slip
  // belongs in the gap before chip 0.
  logic   [       7:0] finger_chip   [FINGER_SLOTS];
  logic   [      13:0] finger_offset [FINGER_SLOTS];
  logic                finger_enabled[FINGER_SLOTS];
  longint              finger_wraps  [FINGER_SLOTS];
  logic   [       7:0] finger_last   [FINGER_SLOTS];
  logic   [SIDX_W-1:0] finger_lag    [FINGER_SLOTS];
  bit                  finger_was    [FINGER_SLOTS];
  longint              finger_seen   [FINGER_SLOTS];
  int                  lag_checks;
  int                  track_block;
  logic   [       1:0] track_last;
  int                  track_slips   [int];
  int                  slip_targets  [$];
  int                  slip_dirs     [$];
  int                  slip_frames   [$];
  bit                  base_known;
  logic   [SIDX_W-1:0] lag_base;

  for (genvar f = 0; f < FINGER_SLOTS; f++) begin : g_lag
    assign finger_chip[f]    = u_dut.g_finger[f].u_finger.chip_r;
    assign finger_offset[f]  = u_dut.g_finger[f].u_finger.offset_r;
    assign finger_enabled[f] = u_dut.g_finger[f].u_finger.enabled_r;
  end

  function automatic int slips_through(int block);
    int sum;
    sum = 0;
    foreach (track_slips[b]) if (b <= block) sum += track_slips[b];
    return sum;
  endfunction

  // Tracked path's blocks and slips of the running frame
  always @(posedge clk) begin
    if (!rst_n || u_dut.finger_load) begin
      track_block = 0;
      track_last  = '0;
      track_slips.delete();
      base_known  = 0;
    end else begin
      if (u_dut.u_track.ref_block_r != track_last) track_block++;
      track_last = u_dut.u_track.ref_block_r;
      if (u_dut.slip != 0) begin
        int target;
        target = track_block + int'(2'(u_dut.slip_block - 2'(track_block)));
        if (track_slips.exists(target)) fail($sformatf("second slip for block %0d", target));
        track_slips[target] = int'(u_dut.slip);
        slip_targets.push_back(target);
        slip_dirs.push_back(int'(u_dut.slip));
        slip_frames.push_back(frame_now);
        if (verbose) $display("slip %0d for block %0d at cycle %0d", u_dut.slip, target, cycle);
      end
    end
  end

  always @(posedge clk) begin
    logic [SIDX_W-1:0] lag;
    bit                started;
    int                block;
    for (int f = 0; f < FINGER_SLOTS; f++) begin
      if (!finger_enabled[f]) begin
        finger_wraps[f] = 0;
        finger_last[f]  = '0;
        finger_seen[f]  = -1;
      end else if (finger_chip[f] < finger_last[f]) begin
        finger_wraps[f]++;
      end
      finger_last[f] = finger_chip[f];
      started = finger_enabled[f] && (signed'(finger_offset[f]) <= 2);
      lag = u_dut.store_idx + SIDX_W'(signed'(finger_offset[f])) -
            SIDX_W'(2 * (256 * finger_wraps[f] + longint'(finger_chip[f]))) -
            SIDX_W'(u_dut.run_fingers_r.f[f].bin);
      if (rst_n && started && finger_was[f] && lag != finger_lag[f] && finger_chip[f] > 1)
        fail($sformatf("finger %0d slipped before chip %0d of a block", f, finger_chip[f]));
      finger_was[f] = started;
      finger_lag[f] = lag;
      block = int'(finger_wraps[f]);
      if (rst_n && started && finger_chip[f] > 1 && finger_seen[f] != block) begin
        finger_seen[f] = block;
        if (!base_known) begin
          base_known = 1;
          lag_base   = lag - SIDX_W'(slips_through(block));
        end else if (lag != lag_base + SIDX_W'(slips_through(block))) begin
          fail($sformatf("finger %0d (bin %0d) is %0d samples off the tracked path's slips in block %0d",
                         f, u_dut.run_fingers_r.f[f].bin,
                         longint'(signed'(lag - lag_base - SIDX_W'(slips_through(block)))), block));
        end
        if (track_slips.exists(block)) lag_checks++;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Results
  // ---------------------------------------------------------------------------
  task automatic finish_test();
    foreach (frames[f]) begin
      rake_frame fr;
      int        expect_blocks;
      real       rms;
      fr = frames[f];
      if (fr.silent) begin
        $display("frame %s not open, blocks %0d", fr.name, blocks_seen[f]);
        if (!ended[f]) fail($sformatf("%s: monitor never passed the frame", fr.name));
        continue;
      end
      expect_blocks = fr.blocks;
      if (fr.abort_after_blocks >= 0) expect_blocks = fr.abort_after_blocks;
      if (fr.stop_after_blocks >= 0) expect_blocks = fr.stop_after_blocks;
      if (fr.reset_after_blocks >= 0) expect_blocks = fr.reset_after_blocks;
      rms = (err_count[f] > 0) ? $sqrt(err_sq[f] / err_count[f]) : 0.0;
      $display("frame %s blocks %0d of %0d, symbols checked %0d, rms error %.3f, max %.3f",
               fr.name, blocks_seen[f], expect_blocks, err_count[f], rms, err_max[f]);
      if (blocks_seen[f] != expect_blocks) fail($sformatf("%s: wrong block count", fr.name));
      if (err_count[f] == 0) fail($sformatf("%s: no symbol checked", fr.name));
      // The Gaussian channel's limits lie just above the model combiner's
      // own error, which comes from the paths' interference
      if (fr.gauss) begin
        real model_rms;
        model_rms    = $sqrt(model_sq / err_count[f]);
        fr.rms_limit = model_rms + 0.1;
        fr.max_limit = model_max + 0.5;
        $display("model: rms error %.3f, max %.3f, %0d slips, gain off the model by %.4f at most,",
                 model_rms, model_max, model_slip_count, gain_err_max);
        $display("       amplitude off the gain by %.4f at most, model step at a slip %.5f (bound %.5f)",
                 amp_err_max, step_max, step_bound);
        if (model_slip_count != skips + repeats)
          fail($sformatf("%0d slips against %0d in the model", skips + repeats, model_slip_count));
        if (model_slip_count == 0) fail("no slip in the model");
        check_lag(fr, blocks_seen[f]);
      end
      if (rms > fr.rms_limit) fail($sformatf("%s: rms error over %.2f", fr.name, fr.rms_limit));
      if (err_max[f] > fr.max_limit) fail($sformatf("%s: error over %.2f", fr.name, fr.max_limit));
    end
    if (dc_gain_limit > 0.0)
      $display("gain off one with the DC offset by %.4f at most (limit %.4f)", dc_gain_max,
               dc_gain_limit);
    $display("slips: %0d skips, %0d repeats, %0d finger lag checks", skips, repeats, lag_checks);
    // A slip for a block whose symbols came out has passed some finger
    foreach (slip_targets[n]) begin
      if (slip_frames[n] < MAX_FRAMES && slip_targets[n] < blocks_seen[slip_frames[n]] &&
          lag_checks == 0)
        fail($sformatf("finger lags never compared after the slip for block %0d", slip_targets[n]));
    end
    if (slip_gap > 0) begin
      bit close;
      close = 0;
      for (int n = 1; n < slip_targets.size(); n++)
        if (slip_targets[n] - slip_targets[n-1] <= slip_gap) close = 1;
      if (!close) fail($sformatf("no two slips within %0d blocks", slip_gap));
    end
    if (plan_on) begin
      string planned;
      string taken;
      int    kept;
      planned = "";
      taken   = "";
      foreach (plan_blocks[n]) planned = {planned, $sformatf(" %0d@%0d", plan_dirs[n], plan_blocks[n])};
      kept = 0;
      foreach (slip_targets[n]) begin
        if (slip_targets[n] >= frames[0].blocks) continue;
        taken = {taken, $sformatf(" %0d@%0d", slip_dirs[n], slip_targets[n])};
        if (kept >= plan_blocks.size() || plan_blocks[kept] != slip_targets[n] ||
            plan_dirs[kept] != slip_dirs[n])
          fail($sformatf("slip %0d for block %0d is not in the plan", slip_dirs[n], slip_targets[n]));
        kept++;
      end
      $display("slips planned:%s, taken:%s", planned, taken);
      if (kept != plan_blocks.size()) fail("planned slips were not taken");
    end
    if (skips < min_skips) fail("no skip was forced");
    if (repeats < min_repeats) fail("no repeat was forced");
    if (need_overlap && !overlapped) fail("second frame did not arrive while the first drained");
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED");
      $fatal(1, "%0d errors", errors);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    rake_frame last;
    longint    done_idx;
    if (!$value$plusargs("case=%s", test_case)) test_case = "single";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("slip_gap=%d", slip_gap)) slip_gap = 0;
    void'($urandom(seed));
    verbose    = $test$plusargs("verbose");
    errors     = 0;
    cycle      = 0;
    frame_now  = 0;
    block_now  = 0;
    pos_now    = 0;
    draining   = 0;
    quiet      = 0;
    skips      = 0;
    repeats    = 0;
    lag_checks = 0;
    model_slips      = 0;
    model_slip_count = 0;
    gain_err_max     = 0.0;
    amp_err_max      = 0.0;
    step_max         = 0.0;
    step_bound   = 0.0;
    model_sq         = 0.0;
    model_max        = 0.0;
    send_hdr   = 0;
    send_abort = 0;
    send_stop  = 0;
    hdr_end    = 0;
    foreach (blocks_seen[f]) begin
      blocks_seen[f] = 0;
      err_sq[f]      = 0.0;
      err_max[f]     = 0.0;
      err_count[f]   = 0;
      ended[f]       = 0;
    end
    setup_case();
    $display("case %s, seed %0d, %0d frames", test_case, seed, frames.size());

    base_idx = ((frames[0].t_frame_start >= 0) ? frames[0].t_frame_start :
                frames[0].sfd_idx - 8000) - 3000;
    last = frames[frames.size()-1];
    done_idx = last.last_idx() + 4000;
    watchdog = (done_idx - base_idx) / 3 + 2000;

    cfg = '0;
    rx_cmd = '0;
    smp = '0;
    tl = '0;
    fingers = '0;
    rxhdr = '0;

    wait (frame_now >= frames.size() || cycle > watchdog);
    while (base_idx + 3 * cycle < done_idx && cycle <= watchdog) @(posedge clk);
    finish_test();
  end

endmodule
