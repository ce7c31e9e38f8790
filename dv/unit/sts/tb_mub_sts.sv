// =============================================================================
// tb_mub_sts.sv : unit testbench of the STS receive check
// =============================================================================

module tb_mub_sts;
  import mub_pkg::*;

  // ===========================================================================
  // Clock, reset and DUT
  // ===========================================================================
  localparam int CLK_HALF = 2;
  localparam longint INDEX_MOD = 64'd1 << SIDX_W;
  localparam longint TIME_MOD = 64'd1 << TIME_W;

  // Timeline of the frame against its SFD reference, in samples
  localparam int START_BEFORE = 3 * PAIR_SAMPLES;
  localparam int SFD_BEFORE = 980;
  localparam int TS_AFTER_SFD = 10;
  localparam int RELEASE_AFTER = 1023;

  logic          clk = 1'b0;
  logic          rst_n = 1'b0;
  mub_cfg_s      cfg = '0;
  mub_rx_cmd_s   rx_cmd = '0;
  mub_sts_key_s  sts_key = '0;
  mub_sts_ctrl_s sts_ctrl = '0;
  mub_smp_s      smp = '0;
  mub_tl_s       tl = '0;
  mub_ts_s       ts = '0;
  mub_sts_res_s  res;
  mub_aoa_lag_s  lag;

  always #(CLK_HALF) clk = ~clk;

  mub_sts dut (
      .i_clk     (clk),
      .i_rst_n   (rst_n),
      .i_cfg     (cfg),
      .i_rx_cmd  (rx_cmd),
      .i_sts     (sts_key),
      .i_sts_ctrl(sts_ctrl),
      .i_smp     (smp),
      .i_tl      (tl),
      .i_ts      (ts),
      .o_res     (res),
      .o_lag     (lag)
  );

  // ===========================================================================
  // Checking and watchdog
  // ===========================================================================
  int     errors = 0;
  int     checks = 0;
  longint cyc = 0;
  longint max_cycles = 200_000;

  always @(posedge clk) begin
    cyc <= cyc + 1;
    if (cyc > max_cycles) begin
      $display("ERROR: cycle watchdog expired at %0d", cyc);
      errors++;
      finish_test();
    end
  end

  task automatic fail(input string what);
    errors++;
    $display("ERROR: %s", what);
  endtask

  task automatic check_eq(input string what, input longint got, input longint want);
    checks++;
    if (got != want) fail($sformatf("%s: got %0d, expected %0d", what, got, want));
  endtask

  task automatic finish_test();
    $display("%0d checks, %0d errors", checks, errors);
    if (errors == 0 && checks > 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  endtask

  // ===========================================================================
  // Case files
  // ===========================================================================
  string       vec;
  longint      cs[string];
  logic [127:0] case_key;
  logic [127:0] case_v;
  int          smp_re[$];
  int          smp_im[$];
  longint      want_re[STS_LAGS];
  longint      want_im[STS_LAGS];
  longint      want_other_re[STS_LAGS];
  longint      want_other_im[STS_LAGS];

  task automatic read_case();
    int    fd;
    string line;
    string name;
    string value;
    int    at;
    fd = $fopen({vec, "/case.txt"}, "r");
    if (fd == 0) begin
      fail("case.txt missing");
      finish_test();
    end
    while ($fgets(line, fd)) begin
      at = -1;
      for (int i = 0; i < line.len(); i++) if (line[i] == "=") at = i;
      if (at < 0) continue;
      name  = line.substr(0, at - 1);
      value = line.substr(at + 1, line.len() - 1);
      if (value[value.len()-1] == "\n") value = value.substr(0, value.len() - 2);
      if (name == "key") void'($sscanf(value, "%h", case_key));
      else if (name == "v") void'($sscanf(value, "%h", case_v));
      else begin
        longint number;
        void'($sscanf(value, "%d", number));
        cs[name] = number;
      end
    end
    $fclose(fd);

    fd = $fopen({vec, "/samples.txt"}, "r");
    while ($fgets(line, fd)) begin
      int re, im;
      if ($sscanf(line, "%d %d", re, im) == 2) begin
        smp_re.push_back(re);
        smp_im.push_back(im);
      end
    end
    $fclose(fd);

    fd = $fopen({vec, "/expect.txt"}, "r");
    for (int lag = 0; lag < STS_LAGS; lag++) begin
      void'($fgets(line, fd));
      void'($sscanf(line, "%d %d", want_re[lag], want_im[lag]));
    end
    $fclose(fd);

    fd = $fopen({vec, "/expect_other.txt"}, "r");
    if (fd == 0) begin
      fail("expect_other.txt missing");
      finish_test();
    end
    for (int lag = 0; lag < STS_LAGS; lag++) begin
      void'($fgets(line, fd));
      void'($sscanf(line, "%d %d", want_other_re[lag], want_other_im[lag]));
    end
    $fclose(fd);
  endtask

  function automatic longint case_value(input string name);
    if (!cs.exists(name)) begin
      $fatal(1, "case value %s missing", name);
    end
    return cs[name];
  endfunction

  // ===========================================================================
  // Stream
  // ===========================================================================
  // Lane 0 of clock c carries model sample m0 + 3 c. The port index is the
  // model index plus the case's shift, modulo 2^34.
  longint m_lane0;
  longint shift;
  longint sfd_m;
  int     n_seg;

  function automatic cplx8_t sample_at(input longint m);
    cplx8_t s;
    s = '0;
    if (m >= 0 && m < smp_re.size()) begin
      s.re = FE_W'(smp_re[m]);
      s.im = FE_W'(smp_im[m]);
    end
    return s;
  endfunction

  // One clock of samples, lane 0 at model index m_lane0
  task automatic step();
    smp.valid <= 1'b1;
    smp.idx   <= SIDX_W'((m_lane0 + shift) % INDEX_MOD);
    for (int lane = 0; lane < LANES; lane++) smp.s[lane] <= sample_at(m_lane0 + lane);
    @(posedge clk);
    m_lane0 += LANES;
  endtask

  function automatic bit crossing(input longint m);
    return (m >= m_lane0) && (m < m_lane0 + LANES);
  endfunction

  // ===========================================================================
  // Monitors
  // ===========================================================================
  int     results = 0;
  longint last_cycle = -1;
  longint done_cycle = -1;
  int     abort_after_done = -1;
  longint res_cycle = -1;
  longint res_m = -1;
  mub_sts_res_s got;
  mub_aoa_lag_s got_lag;
  bit     corr_checked = 0;

  always @(posedge clk) begin
    if (rst_n && dut.last) last_cycle <= cyc;
    if (rst_n && res.valid) begin
      results++;
      got       = res;
      got_lag   = lag;
      res_cycle = cyc;
      res_m     = m_lane0;
    end
    if (rst_n && (lag.valid != res.valid)) fail("lag values not in the clock of the result");
  end

  // The correlation and energy are exact, so every lag is compared bit for bit
  always @(posedge clk) begin
    if (rst_n && dut.done) begin
      corr_checked = 1;
      done_cycle   = cyc;
      for (int lag = 0; lag < STS_LAGS; lag++) begin
        check_eq($sformatf("A[%0d] re", lag + STS_LAG_FIRST), dut.u_corr_ref.acc_re_r[lag],
                 want_re[lag]);
        check_eq($sformatf("A[%0d] im", lag + STS_LAG_FIRST), dut.u_corr_ref.acc_im_r[lag],
                 want_im[lag]);
        check_eq($sformatf("other A[%0d] re", lag + STS_LAG_FIRST),
                 dut.u_corr_other.acc_re_r[lag], want_other_re[lag]);
        check_eq($sformatf("other A[%0d] im", lag + STS_LAG_FIRST),
                 dut.u_corr_other.acc_im_r[lag], want_other_im[lag]);
      end
      check_eq("energy", dut.u_corr_ref.o_energy, case_value("energy"));
      check_eq("other energy", dut.u_corr_other.o_energy, case_value("energy_other"));
    end
  end

  // ===========================================================================
  // Frame
  // ===========================================================================
  // abort_at: model index of an rx abort, or -1. ts_late: send the timestamp
  // only after the correlation is done.
  task automatic run_frame(input longint abort_at, input bit ts_late, input bit new_ctrl,
                           input bit no_start = 0);
    longint end_m;
    longint ts_m;
    bit     ts_sent;
    bit     after_last;
    end_m   = sfd_m + STS_SEG_SAMPLES * n_seg + RELEASE_AFTER;
    ts_m    = sfd_m - SFD_BEFORE + LANES * TS_AFTER_SFD;
    ts_sent = 0;
    after_last = 0;
    m_lane0 = sfd_m - START_BEFORE - 3 * 40 - case_value("phase");

    cfg.sts_mode   = 1'b1;
    cfg.sts_seg    = 2'(case_value("sts_seg"));
    cfg.aoa_mode   = case_value("aoa") != 0;
    cfg.ant_sel    = case_value("ant_sel") != 0;
    cfg.ant_delay0 = cfg.ant_sel ? 16'h5a5a : 16'(case_value("ant_delay"));
    cfg.ant_delay1 = cfg.ant_sel ? 16'(case_value("ant_delay")) : 16'h5a5a;
    sts_key.ok     = case_value("ok") != 0;
    sts_key.key    = case_key;
    sts_key.v      = case_v;

    while (m_lane0 < end_m + 300) begin
      tl.frame_start <= crossing(sfd_m - START_BEFORE) && !no_start;
      tl.sfd         <= crossing(sfd_m - SFD_BEFORE);
      tl.sfd_idx     <= SIDX_W'((sfd_m + shift) % INDEX_MOD);
      tl.drift       <= DRIFT_W'(case_value("drift"));
      rx_cmd.abort   <= crossing(abort_at)
                        || (abort_after_done >= 0 && done_cycle >= 0
                            && cyc == done_cycle + abort_after_done);
      ts.valid       <= 1'b0;
      if (!ts_sent && (ts_late ? (last_cycle >= 0 && cyc > last_cycle + 150) : m_lane0 >= ts_m)) begin
        ts_sent      = 1;
        ts.valid     <= 1'b1;
        ts.ts        <= TIME_W'(case_value("ts"));
        ts.invalid   <= case_value("ts_invalid") != 0;
        ts.fp_offset <= 16'(case_value("fp_offset"));
      end
      // A write after the last needed sample applies to the next frame only
      if (new_ctrl && !after_last && last_cycle >= 0) begin
        after_last = 1;
        sts_ctrl.thresh   <= 8'd255;
        sts_ctrl.min_qual <= 8'd255;
        sts_ctrl.tol      <= '0;
      end
      step();
      if (res.valid && m_lane0 > end_m) fail("result after the release sample");
    end
    tl <= '0;
    rx_cmd <= '0;
    @(posedge clk);
  endtask

  task automatic set_ctrl();
    sts_ctrl.thresh      = 8'(case_value("thresh"));
    sts_ctrl.floor_shift = 3'(case_value("floor"));
    sts_ctrl.tol         = STS_TOL_W'(case_value("tol"));
    sts_ctrl.min_qual    = STS_QUAL_W'(case_value("min_qual"));
  endtask

  task automatic check_result();
    checks++;
    if (results != 1) begin
      fail($sformatf("%0d results, expected one", results));
      return;
    end
    check_eq("fail", got.fail, case_value("fail"));
    check_eq("diff", got.diff, case_value("diff"));
    check_eq("quality", got.quality, case_value("quality"));
    check_eq("ctr", got.ctr, case_v[31:0]);
    check_eq("lag path", got_lag.path, case_value("lag_path"));
    check_eq("lag other_ok", got_lag.other_ok, case_value("other_ok"));
    check_eq("lag port0 re", got_lag.port0.re, case_value("lag0_re"));
    check_eq("lag port0 im", got_lag.port0.im, case_value("lag0_im"));
    check_eq("lag port1 re", got_lag.port1.re, case_value("lag1_re"));
    check_eq("lag port1 im", got_lag.port1.im, case_value("lag1_im"));
    if (case_value("found") != 0 && case_value("ok") != 0) begin
      check_eq("peak lag", longint'(dut.u_fp.peak_r) + STS_LAG_FIRST, case_value("peak_lag"));
      check_eq("fraction", dut.u_fp.frac, case_value("delta"));
      check_eq("ts_sts", dut.u_fp.ts_sts_r, case_value("ts_sts"));
    end
    $display("result: fail %0d diff %0d quality %0d, %0d clocks after the last sample",
             got.fail, got.diff, got.quality, res_cycle - last_cycle);
  endtask

  // ===========================================================================
  // Tests
  // ===========================================================================
  string test_name = "check";

  initial begin
    void'($value$plusargs("test=%s", test_name));
    if (!$value$plusargs("vec=%s", vec)) begin
      fail("no +vec");
      finish_test();
    end
    read_case();
    shift = case_value("shift");
    sfd_m = case_value("sfd_idx") - case_value("first_idx");
    n_seg = int'(case_value("n_seg"));
    max_cycles = (START_BEFORE + 2 * STS_SEG_SAMPLES * n_seg) * 2 / LANES + 20_000;
    set_ctrl();

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (4) @(posedge clk);

    case (test_name)
      "check": begin
        run_frame(-1, 0, 0);
        if (!corr_checked) fail("correlation never done");
        check_result();
      end

      "late_ts": begin
        run_frame(-1, 1, 0);
        if (!corr_checked) fail("correlation never done");
        check_result();
        checks++;
        if (res_cycle <= last_cycle + 150) fail("result before the timestamp");
      end

      "live_ctrl": begin
        run_frame(-1, 0, 1);
        check_result();
      end

      // An abort in the frame's STS gives no result, and the same frame
      // played again gives the full one
      "abort": begin
        longint at;
        at = sfd_m + STS_GAP_SAMPLES + longint'($urandom_range(STS_SEG_SAMPLES * n_seg - 1));
        run_frame(at, 0, 0);
        check_eq("results after an abort", results, 0);
        corr_checked = 0;
        last_cycle   = -1;
        run_frame(-1, 0, 0);
        check_result();
      end

      // An abort in the gap before a later segment, where no lag reads a
      // sample, gives no result, and the same frame played again gives it
      "abort_gap": begin
        longint at;
        at = sfd_m + STS_SEG_SAMPLES * longint'($urandom_range(n_seg - 1, 1))
           + longint'($urandom_range(STS_GAP_SAMPLES - 64, 64));
        run_frame(at, 0, 0);
        check_eq("results after an abort between segments", results, 0);
        corr_checked = 0;
        last_cycle   = -1;
        run_frame(-1, 0, 0);
        check_result();
      end

      // An abort while the lags are read out gives no result and leaves
      // nothing behind for the frame played again
      "abort_readout": begin
        abort_after_done = $urandom_range(120);
        run_frame(-1, 0, 0);
        check_eq("results after an abort in the read-out", results, 0);
        abort_after_done = -1;
        corr_checked     = 0;
        last_cycle       = -1;
        run_frame(-1, 0, 0);
        check_result();
      end

      // An SFD with no frame start after reset starts no check
      "stray": begin
        run_frame(-1, 0, 0, 1);
        check_eq("results after a stray SFD", results, 0);
        check_eq("correlations after a stray SFD", corr_checked, 0);
        last_cycle = -1;
        run_frame(-1, 0, 0);
        check_result();
      end

      default: fail($sformatf("unknown test %s", test_name));
    endcase
    finish_test();
  end

endmodule
