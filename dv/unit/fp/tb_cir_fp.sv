// =============================================================================
// tb_cir_fp.sv : estimate and timestamp chain testbench
// =============================================================================

module tb_cir_fp;

  import mub_pkg::*;

  localparam int WATCHDOG = 2_000_000;
  localparam int WATCHDOG_MEAN = 20_000_000;
  localparam int PULSE_LAG = 60;
  localparam int HALF_SPAN = 40;
  // The noise leaves about 1.9 units RMS per frame, three standard errors of
  // the mean over MEAN_FRAMES are 0.36 units, and the spread table's steps
  // (1/8 sample of width, two units of lag, whole units) allow 0.25 more.
  localparam int MEAN_FRAMES = 256;
  localparam real MEAN_LIMIT = 0.6;
  localparam real PI = 3.14159265358979;

  // The timestamp refers to the start of the held DAC sample, half a sample
  // ahead of the plateau point that the synthetic paths are placed by
  localparam int HALF_SAMPLE = 32;

  logic         clk = 1'b0;
  logic         rst_n = 1'b0;
  mub_cfg_s     cfg;
  mub_live_s    live;
  mub_rx_cmd_s  rx_cmd;
  mub_corr_s    corr;
  mub_tl_s      tl;
  mub_est_s     est;
  mub_win_s     win;
  mub_fingers_s fingers;
  mub_ts_s      ts;

  always #1.5024 clk = ~clk;

  mub_cir u_cir (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_cfg    (cfg),
      .i_rx_cmd (rx_cmd),
      .i_corr   (corr),
      .i_tl     (tl),
      .o_est    (est),
      .o_win    (win),
      .o_fingers(fingers)
  );

  mub_fp u_fp (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .i_cfg   (cfg),
      .i_live  (live),
      .i_rx_cmd(rx_cmd),
      .i_tl    (tl),
      .i_est   (est),
      .i_win   (win),
      .o_ts    (ts)
  );

  int     errors = 0;
  int     checks = 0;
  longint cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  task automatic fail(input string what);
    errors++;
    $error("%s", what);
  endtask

  // Abramowitz and Stegun 7.1.26, error below 1.5e-7
  function automatic real erf(input real x);
    real t, y, sign;
    sign = x < 0.0 ? -1.0 : 1.0;
    x = x < 0.0 ? -x : x;
    t = 1.0 / (1.0 + 0.3275911 * x);
    y    = 1.0 - (((((1.061405429 * t - 1.453152027) * t) + 1.421413741) * t
                   - 0.284496736) * t + 0.254829592) * t * $exp(-x * x);
    return sign * y;
  endfunction

  // Chip held for two samples through a 250 MHz Gaussian low-pass, with the
  // plateau point x = 0 half a sample after the start of the hold
  function automatic real pulse(input real x);
    real sigma;
    sigma = $sqrt($ln(2.0)) / (2.0 * PI * 0.25) * 0.9984;
    return 0.5 * (erf((x + 0.5) / (sigma * $sqrt(2.0))) - erf((x - 1.5) / (sigma * $sqrt(2.0))));
  endfunction

  // ===========================================================================
  // Frame: N_rep preamble pairs and the SFD, one drifting path
  // ===========================================================================
  longint  span_start;
  int      span_len;
  real     ca_re             [];
  real     ca_im             [];
  real     cb_re             [];
  real     cb_im             [];
  int      n_pairs;
  longint  peak_idx          [160];
  int      peak_frac         [160];
  bit      pair_neg          [160];
  longint  stream_idx = 9000;

  real     last_error;
  int      track_from = 1000;
  real     track_shift = 0.0;

  mub_ts_s got;
  int      got_count;
  int      got_pairs;
  int      got_step_sum;
  int      got_step_acc;

  always @(posedge clk) begin
    if (ts.valid) begin
      got       <= ts;
      got_count <= got_count + 1;
    end
    if (est.valid) begin
      got_pairs    <= int'(est.pairs);
      got_step_sum <= int'(est.step_sum);
      got_step_acc <= int'(est.step_acc);
    end
  end

  // Pair k sends a then (-1)^k b, times its SFD sign
  task automatic run_frame(input string name, input int n_rep, input int est_pair, input int n_cir,
                           input real drift, input real start_frac, input real amp,
                           input real phase, input int noise, input int ant_delay, input real tol,
                           input real early = 0.0);
    real    first;
    int     last;
    real    sfd_true;
    real    seg_start;
    longint want;
    longint diff;
    int     next_pair;

    n_pairs    = n_rep + SFD_PAIRS + 1;
    last       = n_rep + SFD_PAIRS - 1;
    span_start = stream_idx;
    span_len   = 2048 * (n_pairs + 1);
    span_len   = span_len - (span_len % 3);
    ca_re      = new[span_len];
    ca_im      = new[span_len];
    cb_re      = new[span_len];
    cb_im      = new[span_len];
    first      = real'(span_start + 1500) + start_frac;

    for (int k = 0; k < n_pairs; k++) begin
      real t;
      pair_neg[k]  = (k >= n_rep && k <= last) ? SFD_NEG[k-n_rep] : 1'b0;
      t            = first + 2048.0 * k * (1.0 + drift);
      if (k >= track_from) t += track_shift;
      peak_idx[k]  = longint'($floor(t));
      peak_frac[k] = int'($floor((t - $floor(t)) * 64.0));
    end
    for (int n = 0; n < span_len; n++) begin
      ca_re[n] = 0.0;
      ca_im[n] = 0.0;
      cb_re[n] = 0.0;
      cb_im[n] = 0.0;
    end
    // The tracked path, and an optional first path 6 dB below it, early samples ahead
    for (int k = 0; k < n_pairs; k++) begin
      for (int path = 0; path < 2; path++) begin
        real sign_a;
        real sign_b;
        real t_a;
        real t_b;
        real gain;
        real angle;
        if (path == 1 && early == 0.0) continue;
        gain   = (path == 0) ? amp : 0.5 * amp;
        angle  = (path == 0) ? phase : phase + 2.3;
        sign_a = pair_neg[k] ? -1.0 : 1.0;
        sign_b = sign_a * ((k % 2 == 0) ? 1.0 : -1.0);
        t_a    = first - ((path == 1) ? early : 0.0) + 2048.0 * k * (1.0 + drift);
        t_b    = t_a + 1024.0 * (1.0 + drift);
        for (int offset = -HALF_SPAN; offset <= HALF_SPAN; offset++) begin
          longint pos;
          real    h;
          pos = longint'($floor(t_a)) + offset - span_start;
          h   = pulse(real'(pos + span_start) - t_a);
          if (pos >= 0 && pos < span_len) begin
            ca_re[pos] += sign_a * gain * h * $cos(angle);
            ca_im[pos] += sign_a * gain * h * $sin(angle);
          end
          pos = longint'($floor(t_b)) + offset - span_start;
          h   = pulse(real'(pos + span_start) - t_b);
          if (pos >= 0 && pos < span_len) begin
            cb_re[pos] += sign_b * gain * h * $cos(angle);
            cb_im[pos] += sign_b * gain * h * $sin(angle);
          end
        end
      end
    end

    // Drive the stream and the timeline
    got_count      = 0;
    cfg            = '0;
    cfg.n_cir      = 7'(n_cir);
    cfg.ant_sel    = 1'b1;
    cfg.ant_delay1 = 16'(ant_delay);
    next_pair      = 0;
    @(negedge clk);
    tl.frame_start = 1'b1;
    @(negedge clk);
    tl.frame_start = 1'b0;
    for (int clock = 0; 3 * clock + 2 < span_len; clock++) begin
      longint idx;
      idx        = span_start + 3 * clock;
      corr.valid = 1'b1;
      corr.idx   = SIDX_W'(idx);
      for (int lane = 0; lane < LANES; lane++) begin
        corr.ca[lane].re =
            CORR_W'(longint'(ca_re[3*clock+lane]) + $urandom_range(2 * noise) - noise);
        corr.ca[lane].im =
            CORR_W'(longint'(ca_im[3*clock+lane]) + $urandom_range(2 * noise) - noise);
        corr.cb[lane].re =
            CORR_W'(longint'(cb_re[3*clock+lane]) + $urandom_range(2 * noise) - noise);
        corr.cb[lane].im =
            CORR_W'(longint'(cb_im[3*clock+lane]) + $urandom_range(2 * noise) - noise);
      end
      tl.pair = 1'b0;
      tl.sfd  = 1'b0;
      if (next_pair <= last && idx + 2 >= peak_idx[next_pair] + PULSE_LAG) begin
        tl.pair       = 1'b1;
        tl.pair_num   = 8'(next_pair);
        tl.peak_idx   = SIDX_W'(peak_idx[next_pair]);
        tl.peak_frac  = 6'(peak_frac[next_pair]);
        tl.sign_valid = 1'b1;
        tl.sign_neg   = pair_neg[next_pair];
        tl.b_neg      = (next_pair % 2 == 1);
        tl.est_start  = (next_pair == est_pair);
        tl.drift      = DRIFT_W'(longint'(drift * 68719476736.0));
        if (next_pair == last) begin
          tl.sfd     = 1'b1;
          tl.sfd_idx = SIDX_W'(peak_idx[last] + 1026);
        end
        next_pair++;
      end
      @(negedge clk);
    end
    corr = '0;
    tl   = '0;
    repeat (200) @(negedge clk);
    stream_idx = span_start + span_len + 5000;

    checks++;
    if (got_count != 1) begin
      fail($sformatf("%s: %0d timestamps", name, got_count));
      return;
    end
    checks++;
    if (got.invalid) begin
      fail($sformatf("%s: timestamp flagged invalid", name));
      return;
    end

    // True SFD reference of the path, in device time units. A correlation
    // peak is the window end, 1022 samples of this clock after the start of
    // its segment plus the drift over half the window, since the chips line
    // up on average at their mean time. The header starts one pair after the
    // start of the last SFD pair.
    seg_start = first - 1022.0 - 511.0 * drift;
    sfd_true  = seg_start - early + 2048.0 * (last + 1) * (1.0 + drift);
    want     = longint'(64.0 * sfd_true) - ant_delay - HALF_SAMPLE;
    diff     = (longint'(got.ts) - want) & ((64'd1 << 40) - 1);
    if (diff >= (64'd1 << 39)) diff -= (64'd1 << 40);
    $display("%s: error %0d units (%0d pairs, bin steps %0d, step_acc %0d)", name, diff, got_pairs,
             got_step_sum, got_step_acc);
    last_error = real'(diff) - (64.0 * sfd_true - real'(ant_delay + HALF_SAMPLE) - real'(want));
    checks++;
    if (diff > tol || diff < -tol) begin
      fail($sformatf("%s: timestamp error %0d units, limit %0.0f", name, diff, tol));
    end
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================
  initial begin
    string test;
    int    seed;
    if (!$value$plusargs("test=%s", test)) test = "drift";
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    cfg            = '0;
    live           = '0;
    rx_cmd         = '0;
    tl             = '0;
    corr           = '0;
    live.fp_factor = 8'h60;
    live.fp_window = 7'd32;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (200) @(negedge clk);

    case (test)
      "drift": begin
        // 40 ppm over N_cir = 8 moves the path by about 18 units from the
        // estimate start to the mean of the folded pairs. The noise puts the
        // first-path threshold above the sidelobes of the band-limited shape,
        // and moves single frames by up to about 3 units.
        for (int trial = 0; trial < 6; trial++) begin
          real frac;
          frac = 0.1 + 0.15 * trial;
          run_frame($sformatf("drift +40 ppm frac %0.2f", frac), 16, 3, 8, 40.0e-6, frac, 20000.0,
                    0.5 * trial, 2800, 400, 6.0);
          run_frame($sformatf("drift -40 ppm frac %0.2f", frac), 16, 3, 8, -40.0e-6, frac, 20000.0,
                    1.0 + 0.5 * trial, 2800, 400, 6.0);
        end
        run_frame("no drift", 16, 3, 8, 0.0, 0.37, 20000.0, 0.2, 2800, 0, 6.0);
        // Five bin steps spread the groups over one sample, which biases the
        // three-bin interpolation by up to about 7 units. Counting the drift
        // twice here would be off by about 165 units.
        run_frame("drift +40 ppm, N_cir 64", 80, 3, 64, 40.0e-6, 0.6, 20000.0, 0.9, 8000, 123,
                  10.0);
      end
      "drift_mean": begin
        // Mean error over the sample fraction at 40 ppm either way. The path
        // moves about 0.57 sample during the estimate, which spreads it evenly
        // about its mean, so the pulse model expects no mean error once the
        // drift is taken from the mean chip time. Taking it from the mean
        // segment peak would move the mean by 511 d samples (1.3 units)
        // against the sign of the drift.
        // The second pass moves the tracked peak by 1/32 sample from the
        // estimate's pair 6 on, so that mub_cir steps a bin before the last
        // group, which then lies one sample apart from the others.
        for (int stepped = 0; stepped < 2; stepped++) begin
          real sum [2];
          for (int sign = 0; sign < 2; sign++) begin
            sum[sign]   = 0.0;
            track_from  = stepped ? 3 + 6 : 1000;
            track_shift = (sign == 0) ? 2.0 / 64.0 : -2.0 / 64.0;
            for (int trial = 0; trial < MEAN_FRAMES; trial++) begin
              real frac;
              frac       = (trial + 0.5) / MEAN_FRAMES;
              last_error = 0.0;
              run_frame($sformatf("drift %s40 ppm%s frac %0.3f", sign == 0 ? "+" : "-",
                                  stepped ? " stepped" : "", frac), 16, 3, 8,
                        sign == 0 ? 40.0e-6 : -40.0e-6, frac, 20000.0, 0.37 * trial + sign, 2800,
                        211, 8.0);
              sum[sign] += last_error;
            end
          end
          track_from = 1000;
          for (int sign = 0; sign < 2; sign++) begin
            real mean;
            mean = sum[sign] / MEAN_FRAMES;
            $display("mean error at %s40 ppm%s: %0.2f units over %0d frames",
                     sign == 0 ? "+" : "-", stepped ? " with a bin step" : "", mean, MEAN_FRAMES);
            checks++;
            if (mean > MEAN_LIMIT || mean < -MEAN_LIMIT)
              fail($sformatf("mean error %0.2f units at %s40 ppm%s, limit %0.2f", mean,
                             sign == 0 ? "+" : "-", stepped ? " with a bin step" : "", MEAN_LIMIT));
          end
        end
      end
      "multipath": begin
        // First path 6 dB below and about 10 ns ahead of the tracked one
        for (int trial = 0; trial < 8; trial++) begin
          real early;
          early = 9.5 + 0.17 * trial;
          run_frame($sformatf("multipath %0.2f samples ahead", early), 16, 3, 8,
                    (trial % 2 == 0) ? 20.0e-6 : -20.0e-6, 0.1 * trial, 20000.0, 0.7 * trial, 2800,
                    77, 8.0, early);
        end
      end
      default: fail({"unknown test ", test});
    endcase

    if (errors == 0 && checks > 0) begin
      $display("%0d checks", checks);
      $display("TEST PASSED");
    end else begin
      $display("%0d errors in %0d checks", errors, checks);
      $display("TEST FAILED");
    end
    $finish;
  end

  initial begin
    string test;
    int    limit;
    if (!$value$plusargs("test=%s", test)) test = "drift";
    limit = (test == "drift_mean") ? WATCHDOG_MEAN : WATCHDOG;
    wait (cycle > limit);
    $error("watchdog: %0d cycles", limit);
    $display("TEST FAILED");
    $finish;
  end

endmodule
