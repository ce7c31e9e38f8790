// =============================================================================
// tb_mub_aoa.sv : unit testbench of the angle-of-arrival unit
// =============================================================================

module tb_mub_aoa;
  import mub_pkg::*;

  // ===========================================================================
  // Clock, reset and DUT
  // ===========================================================================
  localparam int CLK_HALF = 2;
  localparam longint INDEX_MOD = 64'd1 << SIDX_W;

  // Stated latencies of the unit
  localparam int LATENCY = 69;
  localparam int CAL_LATENCY = 21;

  // Swap points from the air interface: x_s - 512, x_s = sfd_idx + 1024 + 5120 s
  localparam longint CHIPS_AFTER_SFD = 1024;
  localparam longint SEGMENT_PERIOD = 5120;
  localparam longint SWAP_LEAD = 512;

  logic          clk = 1'b0;
  logic          rst_n = 1'b0;
  mub_cfg_s      cfg = '0;
  mub_rx_cmd_s   rx_cmd = '0;
  mub_tl_s       tl = '0;
  mub_smp_s      smp = '0;
  mub_aoa_ctrl_s ctrl = '0;
  mub_sts_res_s  sts_res = '0;
  mub_aoa_lag_s  lag = '0;
  mub_sts_res_s  res;
  mub_aoa_res_s  aoa_res;
  mub_aoa_cal_s  cal;
  logic          ant_swap;

  always #(CLK_HALF) clk = ~clk;

  mub_aoa dut (
      .i_clk     (clk),
      .i_rst_n   (rst_n),
      .i_cfg     (cfg),
      .i_rx_cmd  (rx_cmd),
      .i_tl      (tl),
      .i_smp     (smp),
      .i_ctrl    (ctrl),
      .i_sts_res (sts_res),
      .i_lag     (lag),
      .o_res     (res),
      .o_aoa     (aoa_res),
      .o_cal     (cal),
      .o_ant_swap(ant_swap)
  );

  // ===========================================================================
  // Checking and watchdog
  // ===========================================================================
  int     errors = 0;
  int     checks = 0;
  longint cyc = 0;
  longint max_cycles = 2_000_000;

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
    if (errors < 40) $display("ERROR: %s", what);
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
  // Monitors
  // ===========================================================================
  int                  results = 0;
  longint              sts_cycle = -1;
  longint              res_cycle = -1;
  mub_sts_res_s        res_got;
  mub_aoa_res_s        aoa_got;
  logic signed  [15:0] phasor_x_got;
  logic signed  [15:0] phasor_y_got;
  int                  dones = 0;
  longint              done_cycle = -1;
  mub_aoa_cal_s        cal_got;
  bit                  start_seen = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (sts_res.valid) sts_cycle = cyc;
      if (res.valid) begin
        results++;
        res_cycle    = cyc;
        res_got      = res;
        aoa_got      = aoa_res;
        phasor_x_got = dut.u_phase.phasor_x_r;
        phasor_y_got = dut.u_phase.phasor_y_r;
      end else if (aoa_res != '0) begin
        fail($sformatf("AoA fields without a result at clock %0d", cyc));
      end
      if (cal.done) begin
        dones++;
        done_cycle = cyc;
        cal_got    = cal;
      end
      if (cal.load && !cal.done) fail("o_cal.load without o_cal.done");
      if (start_seen) begin
        checks++;
        if (!cal.busy) fail("o_cal.busy low in the clock after a start");
      end
      start_seen = ctrl.cal_start;
    end
  end

  // ===========================================================================
  // Frames
  // ===========================================================================
  string vec;
  int    frames = 0;

  // Fields of one line of frames.txt, in the order aoa_case.py writes them
  typedef enum int {
    F_STS_MODE,
    F_AOA_MODE,
    F_SEG,
    F_ANT_SEL,
    F_A0_RE,
    F_A0_IM,
    F_A1_RE,
    F_A1_IM,
    F_OTHER_OK,
    F_FAIL,
    F_DIFF,
    F_QUALITY,
    F_CTR,
    F_PHASE,
    F_SPACING,
    F_START_AT,
    F_START_K,
    F_START_LOG2N,
    F_START_LOAD,
    F_CLEAR_AT,
    F_CLEAR_K,
    F_CLEAR_KIND,
    F_RESULT,
    F_FRAME,
    F_INVALID,
    F_CLIP,
    F_PDOA,
    F_ANGLE,
    F_MAG0,
    F_MAG1,
    F_PHASOR_X,
    F_PHASOR_Y,
    F_DONE,
    F_MEAN,
    F_COHERENCE,
    F_LOAD,
    F_BUSY,
    FIELDS
  } field_e;

  function automatic bit parse_line(input string line, output longint value[FIELDS]);
    int     count;
    int     at;
    string  token;
    longint number;
    if (line.len() < 2 || line[0] != "F") return 0;
    count = 0;
    at    = 1;
    while (at < line.len() && count < FIELDS) begin
      int first;
      while (at < line.len() && (line[at] == " " || line[at] == "\n")) at++;
      if (at >= line.len()) break;
      first = at;
      while (at < line.len() && line[at] != " " && line[at] != "\n") at++;
      token = line.substr(first, at - 1);
      void'($sscanf(token, "%d", number));
      value[count] = number;
      count++;
    end
    return count == FIELDS;
  endfunction

  // Clock of a start or clear against the frame's i_sts_res.valid, -1 for none
  function automatic int start_clock(input longint at, input longint k);
    case (at)
      1: return int'(k % LATENCY);
      2: return LATENCY;
      3: return LATENCY + 1 + int'(k % (CAL_LATENCY - 1));
      4: return LATENCY + CAL_LATENCY;
      default: return -1;
    endcase
  endfunction

  function automatic int clear_clock(input longint at, input longint k);
    case (at)
      1: return int'(k % (LATENCY + 1));
      2: return LATENCY + int'(k);
      default: return -1;
    endcase
  endfunction

  task automatic run_frame(input longint f[FIELDS]);
    int start_at;
    int clear_at;
    int window;
    int out_latency;
    bit aoa_frame;

    aoa_frame   = f[F_STS_MODE] != 0 && f[F_AOA_MODE] != 0;
    out_latency = aoa_frame ? LATENCY : 0;
    start_at    = start_clock(f[F_START_AT], f[F_START_K]);
    clear_at    = clear_clock(f[F_CLEAR_AT], f[F_CLEAR_K]);
    window      = LATENCY + CAL_LATENCY + 4;
    if (clear_at >= window) window = clear_at + 2;

    // Frame start with the frame's bank
    cfg.sts_mode   <= f[F_STS_MODE] != 0;
    cfg.aoa_mode   <= f[F_AOA_MODE] != 0;
    cfg.sts_seg    <= 2'(f[F_SEG]);
    cfg.ant_sel    <= f[F_ANT_SEL] != 0;
    tl.frame_start <= 1'b1;
    @(posedge clk);
    tl.frame_start <= 1'b0;
    cfg            <= '0;
    repeat ($urandom_range(1, 4)) @(posedge clk);

    results = 0;
    dones   = 0;

    for (int rel = 0; rel <= window; rel++) begin
      sts_res.valid <= rel == 0;
      lag.valid     <= rel == 0;
      if (rel == 0) begin
        sts_res.fail    <= f[F_FAIL] != 0;
        sts_res.diff    <= STS_DIFF_W'(f[F_DIFF]);
        sts_res.quality <= STS_QUAL_W'(f[F_QUALITY]);
        sts_res.ctr     <= STS_CTR_W'(f[F_CTR]);
        lag.path        <= f[F_FAIL] == 0;
        lag.other_ok    <= f[F_OTHER_OK] != 0;
        lag.port0.re    <= STS_ACC_W'(f[F_A0_RE]);
        lag.port0.im    <= STS_ACC_W'(f[F_A0_IM]);
        lag.port1.re    <= STS_ACC_W'(f[F_A1_RE]);
        lag.port1.im    <= STS_ACC_W'(f[F_A1_IM]);
        ctrl.spacing    <= AOA_MAG_W'(f[F_SPACING]);
        ctrl.cal_phase  <= AOA_ANGLE_W'(f[F_PHASE]);
      end else begin
        // Settings after the sampling clock must not reach the frame
        sts_res        <= '0;
        lag            <= '0;
        ctrl.spacing   <= AOA_MAG_W'($urandom);
        ctrl.cal_phase <= AOA_ANGLE_W'($urandom);
      end

      ctrl.cal_start <= rel == start_at;
      if (rel == start_at) begin
        ctrl.cal_log2n <= AOA_LOG2N_W'(f[F_START_LOG2N]);
        ctrl.cal_load  <= f[F_START_LOAD] != 0;
      end else begin
        ctrl.cal_log2n <= AOA_LOG2N_W'($urandom);
        ctrl.cal_load  <= 1'($urandom);
      end

      rx_cmd.abort   <= rel == clear_at && f[F_CLEAR_KIND] == 0;
      tl.abort       <= rel == clear_at && f[F_CLEAR_KIND] == 1;
      tl.frame_start <= rel == clear_at && f[F_CLEAR_KIND] == 2;
      cfg.sts_mode   <= f[F_STS_MODE] != 0;
      cfg.aoa_mode   <= f[F_AOA_MODE] != 0;
      cfg.sts_seg    <= 2'(f[F_SEG]);
      @(posedge clk);
    end
    ctrl.cal_start <= 1'b0;
    rx_cmd         <= '0;
    tl             <= '0;
    @(posedge clk);
    frames++;

    // Result
    if (f[F_RESULT] != 0) begin
      check_eq($sformatf("frame %0d: results", frames), results, 1);
      if (results == 1) begin
        check_eq($sformatf("frame %0d: result latency", frames), res_cycle - sts_cycle,
                 out_latency);
        check_eq($sformatf("frame %0d: fail", frames), res_got.fail, f[F_FAIL]);
        check_eq($sformatf("frame %0d: diff", frames), res_got.diff, f[F_DIFF]);
        check_eq($sformatf("frame %0d: quality", frames), res_got.quality, f[F_QUALITY]);
        check_eq($sformatf("frame %0d: ctr", frames), res_got.ctr, f[F_CTR]);
        check_eq($sformatf("frame %0d: frame", frames), aoa_got.frame, f[F_FRAME]);
        check_eq($sformatf("frame %0d: invalid", frames), aoa_got.invalid, f[F_INVALID]);
        check_eq($sformatf("frame %0d: clip", frames), aoa_got.clip, f[F_CLIP]);
        check_eq($sformatf("frame %0d: pdoa", frames), aoa_got.pdoa, f[F_PDOA]);
        check_eq($sformatf("frame %0d: angle", frames), aoa_got.angle, f[F_ANGLE]);
        check_eq($sformatf("frame %0d: mag0", frames), aoa_got.mag0, f[F_MAG0]);
        check_eq($sformatf("frame %0d: mag1", frames), aoa_got.mag1, f[F_MAG1]);
        if (f[F_FRAME] != 0 && f[F_INVALID] == 0) begin
          check_eq($sformatf("frame %0d: phasor x", frames), phasor_x_got, f[F_PHASOR_X]);
          check_eq($sformatf("frame %0d: phasor y", frames), phasor_y_got, f[F_PHASOR_Y]);
        end
      end
    end else begin
      check_eq($sformatf("frame %0d: results after a clear", frames), results, 0);
    end

    // Calibration
    if (f[F_DONE] != 0) begin
      check_eq($sformatf("frame %0d: dones", frames), dones, 1);
      if (dones == 1) begin
        check_eq($sformatf("frame %0d: done latency", frames), done_cycle - res_cycle, CAL_LATENCY);
        check_eq($sformatf("frame %0d: mean", frames), cal_got.mean, f[F_MEAN]);
        check_eq($sformatf("frame %0d: coherence", frames), cal_got.coherence, f[F_COHERENCE]);
        check_eq($sformatf("frame %0d: load", frames), cal_got.load, f[F_LOAD]);
      end
    end else begin
      check_eq($sformatf("frame %0d: dones", frames), dones, 0);
    end
    check_eq($sformatf("frame %0d: busy", frames), cal.busy, f[F_BUSY]);
  endtask

  task automatic run_file();
    int     fd;
    string  line;
    longint f    [FIELDS];
    fd = $fopen({vec, "/frames.txt"}, "r");
    if (fd == 0) begin
      fail("frames.txt missing");
      finish_test();
    end
    while ($fgets(
        line, fd
    )) begin
      if (line.len() < 2) continue;
      if (!parse_line(line, f)) begin
        fail($sformatf("unparsed line: %s", line));
        continue;
      end
      run_frame(f);
    end
    $fclose(fd);
    if (frames == 0) fail("no frames");
    $display("%0d frames", frames);
  endtask

  // Results with no frame started since reset belong to no AoA frame, so each
  // passes in its own clock with zero AoA fields
  task automatic stray_results();
    mub_sts_res_s sent;
    for (int index = 0; index < 4; index++) begin
      results = 0;
      sent = '{
          valid: 1'b1,
          fail: 1'($urandom),
          diff: STS_DIFF_W'($urandom),
          quality: STS_QUAL_W'($urandom),
          ctr: STS_CTR_W'($urandom)
      };
      sts_res      <= sent;
      lag.valid    <= 1'b1;
      lag.other_ok <= 1'b1;
      lag.port0    <= '{re: STS_ACC_W'($urandom), im: STS_ACC_W'($urandom)};
      lag.port1    <= '{re: STS_ACC_W'($urandom), im: STS_ACC_W'($urandom)};
      @(posedge clk);
      sts_res <= '0;
      lag     <= '0;
      repeat (LATENCY + 10) @(posedge clk);
      check_eq($sformatf("stray result %0d: results", index), results, 1);
      check_eq($sformatf("stray result %0d: latency", index), res_cycle - sts_cycle, 0);
      check_eq($sformatf("stray result %0d: fields", index), res_got == sent, 1);
      check_eq($sformatf("stray result %0d: frame", index), aoa_got.frame, 0);
    end
  endtask

  // A second result while one is held breaks the unit's input contract, which
  // its assertion must report
  task automatic overlap();
    cfg.sts_mode   <= 1'b1;
    cfg.aoa_mode   <= 1'b1;
    cfg.sts_seg    <= 2'd1;
    tl.frame_start <= 1'b1;
    @(posedge clk);
    tl.frame_start <= 1'b0;
    results = 0;
    for (int rel = 0; rel < LATENCY + 10; rel++) begin
      sts_res.valid <= rel == 0 || rel == 10;
      lag.valid     <= rel == 0 || rel == 10;
      @(posedge clk);
    end
    check_eq("results", results, 1);
    check_eq("latency of the first result", res_cycle - sts_cycle + 10, LATENCY);
  endtask

  // ===========================================================================
  // Antenna swap
  // ===========================================================================
  // Expected swap from the air interface's segment ports, one clock after the
  // clock that carries the swap sample
  longint idx_next = 0;
  bit     swap_expected = 0;
  longint points            [$];
  int     swaps_seen = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      checks++;
      if (ant_swap !== swap_expected) begin
        fail($sformatf("o_ant_swap %0d, expected %0d at clock %0d", ant_swap, swap_expected, cyc));
      end
      if (rx_cmd.abort || tl.abort || tl.frame_start) begin
        swap_expected <= 1'b0;
        points.delete();
      end else if (smp.valid && points.size() > 0) begin
        if (((points[0] - longint'(smp.idx)) % INDEX_MOD + INDEX_MOD) % INDEX_MOD < LANES) begin
          swap_expected <= !swap_expected;
          swaps_seen++;
          void'(points.pop_front());
        end
      end
    end
  end

  // One clock of the sample stream, with a clock in twenty not valid
  task automatic stream_clock();
    smp.valid <= $urandom_range(19) != 0;
    smp.idx   <= SIDX_W'(idx_next);
    @(posedge clk);
    if (smp.valid) idx_next = (idx_next + LANES) % INDEX_MOD;
  endtask

  task automatic stream(input int clocks);
    repeat (clocks) stream_clock();
  endtask

  // seg: STS_SEG code. clear_kind: -1 none, else 0 rx abort, 1 tl.abort,
  // 2 frame start, given clear_after clocks after the SFD
  task automatic swap_frame(input bit sts_mode, input bit aoa_mode, input int seg,
                            input bit ant_sel, input int clear_kind, input int clear_after,
                            input bit second_sfd = 0);
    longint sfd_idx;
    longint last_point;
    int     n_seg;
    bit     aoa_frame;
    int     swaps_before;
    n_seg     = 1 << seg;
    aoa_frame = sts_mode && aoa_mode;

    cfg.sts_mode   <= sts_mode;
    cfg.aoa_mode   <= aoa_mode;
    cfg.sts_seg    <= 2'(seg);
    cfg.ant_sel    <= ant_sel;
    tl.frame_start <= 1'b1;
    stream_clock();
    tl.frame_start <= 1'b0;
    cfg            <= '0;
    stream($urandom_range(10, 300));

    // SFD reference ahead of the stream, as acquisition gives it
    sfd_idx = (idx_next + $urandom_range(100, 1000)) % INDEX_MOD;
    tl.sfd     <= 1'b1;
    tl.sfd_idx <= SIDX_W'(sfd_idx);
    if (aoa_frame && n_seg == 2) begin
      points.push_back((sfd_idx + CHIPS_AFTER_SFD - SWAP_LEAD) % INDEX_MOD);
      points.push_back((sfd_idx + CHIPS_AFTER_SFD + SEGMENT_PERIOD - SWAP_LEAD) % INDEX_MOD);
    end else if (aoa_frame && n_seg == 4) begin
      points.push_back((sfd_idx + CHIPS_AFTER_SFD + SEGMENT_PERIOD - SWAP_LEAD) % INDEX_MOD);
      points.push_back((sfd_idx + CHIPS_AFTER_SFD + 3 * SEGMENT_PERIOD - SWAP_LEAD) % INDEX_MOD);
    end
    stream_clock();
    tl.sfd <= 1'b0;
    swaps_before = swaps_seen;

    // A later SFD of the same frame is not taken
    if (second_sfd) begin
      stream(5);
      tl.sfd     <= 1'b1;
      tl.sfd_idx <= SIDX_W'(sfd_idx + 700);
      stream_clock();
      tl.sfd <= 1'b0;
    end

    last_point = CHIPS_AFTER_SFD + (n_seg - 1) * SEGMENT_PERIOD;
    for (int clock = 0; clock < (last_point + 2048) / LANES; clock++) begin
      rx_cmd.abort   <= clock == clear_after && clear_kind == 0;
      tl.abort       <= clock == clear_after && clear_kind == 1;
      tl.frame_start <= clock == clear_after && clear_kind == 2;
      stream_clock();
    end
    rx_cmd <= '0;
    tl     <= '0;
    stream(4);
    frames++;
    if (clear_kind < 0) begin
      check_eq($sformatf("swap frame %0d: swaps", frames), swaps_seen - swaps_before,
               (aoa_frame && n_seg > 1) ? 2 : 0);
    end
    check_eq($sformatf("swap frame %0d: points left", frames), points.size(), 0);
    check_eq($sformatf("swap frame %0d: swap at the end", frames), ant_swap, 0);
  endtask

  task automatic run_switch();
    // An SFD with no frame start after reset swaps nothing
    tl.sfd     <= 1'b1;
    tl.sfd_idx <= SIDX_W'(idx_next + 200);
    stream_clock();
    tl.sfd <= 1'b0;
    stream(2000);

    for (int seg = 0; seg < 3; seg++) begin
      for (int ant_sel = 0; ant_sel < 2; ant_sel++) begin
        swap_frame(1, 1, seg, ant_sel, -1, 0, ant_sel);
        swap_frame(1, 0, seg, ant_sel, -1, 0);
        swap_frame(0, 1, seg, ant_sel, -1, 0);
      end
    end

    // Clears before the first swap, between the swaps and after the last
    for (int kind = 0; kind < 3; kind++) begin
      swap_frame(1, 1, 1, kind % 2, kind, 50);
      swap_frame(1, 1, 1, kind % 2, kind, (1024 + 2560) / LANES);
      swap_frame(1, 1, 2, kind % 2, kind, (1024 + 2 * 5120) / LANES);
      swap_frame(1, 1, 2, kind % 2, kind, (1024 + 3 * 5120 + 1200) / LANES);
    end

    // Sample index wrapping between the swaps
    idx_next = INDEX_MOD - 3 * 5120 - 1;
    swap_frame(1, 1, 2, 0, -1, 0);
    idx_next = INDEX_MOD - 5120 - 2;
    swap_frame(1, 1, 1, 1, -1, 0);
  endtask

  // ===========================================================================
  // Tests
  // ===========================================================================
  string test_name = "frames";

  initial begin
    void'($value$plusargs("test=%s", test_name));
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (4) @(posedge clk);

    case (test_name)
      "frames": begin
        if (!$value$plusargs("vec=%s", vec)) begin
          fail("no +vec");
          finish_test();
        end
        run_file();
      end

      "after_reset": begin
        if (!$value$plusargs("vec=%s", vec)) begin
          fail("no +vec");
          finish_test();
        end
        stray_results();
        run_file();
      end

      "switch": run_switch();

      "overlap": overlap();

      default: fail($sformatf("unknown test %s", test_name));
    endcase
    finish_test();
  end

endmodule
