// =============================================================================
// tb_mub_sts_gen.sv : unit testbench of the STS chip generator
// =============================================================================

module tb_mub_sts_gen;
  import mub_pkg::*;

  // ===========================================================================
  // Clock, reset and DUT
  // ===========================================================================
  localparam int CLK_HALF = 2;
  localparam int LEAD_CLOCKS = 16;
  localparam int GAP_CLOCKS = 342;

  logic         clk = 1'b0;
  logic         rst_n = 1'b0;
  logic         start = 1'b0;
  logic         stop = 1'b0;
  mub_sts_key_s sts = '0;
  logic [  1:0] seg = '0;
  logic [  1:0] valid;
  logic [  1:0] chip;
  logic [  1:0] take = '0;
  logic         underrun;
  logic         busy;

  always #(CLK_HALF) clk = ~clk;

  mub_sts_gen u_dut (
      .i_clk     (clk),
      .i_rst_n   (rst_n),
      .i_start   (start),
      .i_stop    (stop),
      .i_sts     (sts),
      .i_seg     (seg),
      .o_valid   (valid),
      .o_chip    (chip),
      .i_take    (take),
      .o_underrun(underrun),
      .o_busy    (busy)
  );

  // ===========================================================================
  // Checking and watchdog
  // ===========================================================================
  int unsigned errors = 0;
  longint      cyc = 0;
  longint      max_cycles = 400_000;
  string       test_name = "frame";
  string       arg_vec = "";
  string       arg_pace = "max";
  int          arg_frames = 1;

  always @(posedge clk) begin
    cyc <= cyc + 1;
    if (cyc > max_cycles) begin
      $display("ERROR: cycle watchdog expired at %0d", cyc);
      errors++;
      finish_test();
    end
  end

  task automatic check(input bit ok, input string msg);
    if (!ok) begin
      errors++;
      $display("ERROR at cycle %0d: %s", cyc, msg);
      if (errors > 20) finish_test();
    end
  endtask

  task automatic finish_test();
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED (%0d errors)", errors);
      $fatal(1, "tb_mub_sts_gen failed");
    end
  endtask

  // ===========================================================================
  // Expected chips from the vector files
  // ===========================================================================
  logic [127:0] vec_key;
  logic [127:0] vec_v;
  int           vec_seg;
  bit           exp_chips[$];

  task automatic read_vectors();
    int   fd;
    int   code;
    logic bit_value;
    fd = $fopen({arg_vec, "/frame.hex"}, "r");
    if (fd == 0) begin
      check(1'b0, {"cannot open ", arg_vec, "/frame.hex"});
      finish_test();
    end
    code = $fscanf(fd, "%h\n%h\n%h\n", vec_key, vec_v, vec_seg);
    $fclose(fd);
    check(code == 3, "frame.hex does not hold key, V and STS_SEG");

    fd = $fopen({arg_vec, "/chips.bin"}, "r");
    if (fd == 0) begin
      check(1'b0, {"cannot open ", arg_vec, "/chips.bin"});
      finish_test();
    end
    while (!$feof(fd)) begin
      code = $fscanf(fd, "%b\n", bit_value);
      if (code == 1) begin
        exp_chips.push_back(bit_value);
      end else if (code != -1) begin
        check(1'b0, $sformatf("unparsed line %0d of chips.bin", exp_chips.size() + 1));
        break;
      end
    end
    $fclose(fd);
    check(exp_chips.size() == arg_frames * frame_chips(vec_seg),
          $sformatf("chips.bin holds %0d chips, %0d frames of STS_SEG %0d need %0d",
                    exp_chips.size(), arg_frames, vec_seg, arg_frames * frame_chips(vec_seg)));
  endtask

  function automatic int segments(input int code);
    return (code == 0) ? 1 : (code == 1) ? 2 : STS_SEG_MAX;
  endfunction

  function automatic int frame_chips(input int code);
    return STS_SEG_CHIPS * segments(code);
  endfunction

  function automatic logic [127:0] advance(input logic [127:0] value, input int code);
    return {value[127:32], value[31:0] + 32'(STS_SEG_BLOCKS * segments(code))};
  endfunction

  // ===========================================================================
  // Driver
  // ===========================================================================
  task automatic do_reset(input int clocks);
    rst_n = 1'b0;
    repeat (clocks) @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic pulse_start(input logic [127:0] k, input logic [127:0] value, input int code);
    start   = 1'b1;
    sts.ok  = 1'b1;
    sts.key = k;
    sts.v   = value;
    seg     = 2'(code);
    @(negedge clk);
    start   = 1'b0;
    sts     = {$urandom, {8{$urandom}}};
    seg     = 2'($urandom);
  endtask

  // Chips wanted in clock t of a segment: the transmit pace is three samples a
  // clock at two samples a chip
  function automatic int wanted(input string pace, input int t);
    case (pace)
      "random": return $urandom_range(0, 2);
      "tx":     return 1 + (t % 2);
      default:  return 2;
    endcase
  endfunction

  // Takes count chips starting at first and checks them. With last_start the
  // next frame is started in the clock of the final take.
  task automatic take_frame(input int first, input int count, input string pace,
                            input string name, input bit last_start = 1'b0,
                            input logic [127:0] next_v = '0, input int stop_after = -1);
    int n;
    int t;
    int want;
    int got;
    n = 0;
    t = 0;
    while (n < count) begin
      if (stop_after >= 0 && n >= stop_after) begin
        take = '0;
        return;
      end
      // Silent samples between segments
      if (pace == "tx" && n != 0 && n % STS_SEG_CHIPS == 0 && t != 0) begin
        repeat (GAP_CLOCKS) @(negedge clk);
        t = 0;
      end
      want = wanted(pace, t);
      if (want > count - n) want = count - n;
      got = (valid == 2'b11) ? 2 : (valid == 2'b01) ? 1 : 0;
      check(valid == 2'b00 || valid == 2'b01 || valid == 2'b11,
            $sformatf("%s: o_valid %b", name, valid));
      check(count - n < 2 || got == 2,
            $sformatf("%s: %0d chips ready at chip %0d, clock %0d of the frame", name, got, n, t));
      // The take follows the pace alone, as in the transmitter
      for (int i = 0; i < want && i < got; i++) begin
        check(chip[i] === exp_chips[first+n+i],
              $sformatf("%s: chip %0d is %b, expected %b", name, n + i, chip[i],
                        exp_chips[first+n+i]));
      end
      check(!underrun, $sformatf("%s: underrun at chip %0d", name, n));
      check(busy, $sformatf("%s: not busy at chip %0d", name, n));
      take = 2'(want);
      n += want;
      t++;
      if (n == count && last_start) begin
        pulse_start(vec_key, next_v, vec_seg);
        take = '0;
        return;
      end
      @(negedge clk);
      take = '0;
    end
  endtask

  // Busy from the clock after the start, while the first blocks are made
  task automatic wait_lead(input int extra);
    check(busy, "not busy in the clock after the start");
    repeat (LEAD_CLOCKS - 1 + extra) begin
      @(negedge clk);
      check(busy, "not busy in the lead");
    end
  endtask

  // ===========================================================================
  // Tests
  // ===========================================================================
  // Frames back to back from the vector files, the next started in the clock
  // of the last take
  task automatic test_frame();
    logic [127:0] frame_v;
    int           count;
    read_vectors();
    count   = frame_chips(vec_seg);
    frame_v = vec_v;
    max_cycles = cyc + 40_000 * arg_frames * segments(vec_seg);
    pulse_start(vec_key, frame_v, vec_seg);
    for (int f = 0; f < arg_frames; f++) begin
      wait_lead((f == 0) ? 0 : $urandom_range(0, 40));
      take_frame(f * count, count, arg_pace, $sformatf("frame %0d", f), f + 1 < arg_frames,
                 advance(frame_v, vec_seg));
      frame_v = advance(frame_v, vec_seg);
    end
    check(valid == 2'b00, $sformatf("o_valid %b after the last chip", valid));
    check(!busy, "busy after the last chip");
    check(!underrun, "underrun at the end");
    repeat (30) begin
      @(negedge clk);
      check(valid == 2'b00 && !busy, "chips or busy after the frame");
    end
    $display("frame: %0d frames of %0d chips checked, pace %s", arg_frames, count, arg_pace);
  endtask

  // Stops and restarts at random points, each followed by a clean frame
  task automatic test_stop();
    int count;
    int cut;
    read_vectors();
    count = frame_chips(vec_seg);
    max_cycles = cyc + 400_000;
    for (int round = 0; round < 12; round++) begin
      pulse_start(vec_key, vec_v, vec_seg);
      cut = (round < 6) ? round * 3 : $urandom_range(0, 700);
      if (cut < LEAD_CLOCKS) begin
        repeat (cut) @(negedge clk);
      end else begin
        wait_lead(0);
        take_frame(0, count, "random", "cut", 1'b0, '0, cut);
      end
      if (round % 2 == 0) begin
        stop = 1'b1;
        @(negedge clk);
        stop = 1'b0;
        check(!busy && valid == 2'b00, $sformatf("stop at %0d: still busy", cut));
        repeat ($urandom_range(0, 20)) begin
          @(negedge clk);
          check(!busy && valid == 2'b00, $sformatf("stop at %0d: chips after the stop", cut));
        end
      end
      // Every fourth restart comes with a stop in the same clock, which the
      // start must win
      stop = (round % 4 == 3);
      pulse_start(vec_key, vec_v, vec_seg);
      stop = 1'b0;
      wait_lead($urandom_range(0, 5));
      take_frame(0, count, "random", $sformatf("after cut %0d", round));
      check(!busy, "busy after the last chip");
    end
  endtask

  // Takes from the clock after the start, before any chip is ready
  task automatic test_early();
    read_vectors();
    pulse_start(vec_key, vec_v, vec_seg);
    check(valid == 2'b00, "chips ready in the clock after the start");
    check(!underrun, "underrun before any take");
    take = 2'd1;
    @(negedge clk);
    take = '0;
    check(underrun, "no underrun for a take before the first chip");
    repeat (40) begin
      check(busy, "not busy after the underrun");
      @(negedge clk);
    end
    check(underrun, "underrun flag not held");
    pulse_start(vec_key, vec_v, vec_seg);
    check(!underrun, "underrun flag not cleared by a start");
    wait_lead(0);
    take_frame(0, frame_chips(vec_seg), "max", "after the early take");
  endtask

  // A take past the frame's last chip, which the generator must flag and its
  // frame assertion must report
  task automatic test_overtake();
    read_vectors();
    pulse_start(vec_key, vec_v, vec_seg);
    wait_lead(0);
    take_frame(0, frame_chips(vec_seg), "max", "frame");
    check(!underrun, "underrun within the frame");
    take = 2'd1;
    @(negedge clk);
    take = '0;
    check(underrun, "no underrun for a take past the frame");
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================
  initial begin
    int seed;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("vec=%s", arg_vec));
    void'($value$plusargs("pace=%s", arg_pace));
    void'($value$plusargs("frames=%d", arg_frames));

    do_reset(4);
    @(negedge clk);
    check(!busy && valid == 2'b00 && !underrun, "outputs active after reset");
    case (test_name)
      "frame": test_frame();
      "stop":  test_stop();
      "early": test_early();
      "overtake": test_overtake();
      default: begin
        errors++;
        $display("ERROR: unknown test %s", test_name);
      end
    endcase
    repeat (20) @(negedge clk);
    finish_test();
  end

endmodule
