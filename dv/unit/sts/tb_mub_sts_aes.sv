// =============================================================================
// tb_mub_sts_aes.sv : unit testbench of the AES-128 core
// =============================================================================

module tb_mub_sts_aes;

  // ===========================================================================
  // Clock, reset and DUT
  // ===========================================================================
  localparam int CLK_HALF = 2;
  localparam int LATENCY = 11;
  localparam int INTERVAL = 10;

  logic         clk = 1'b0;
  logic         rst_n = 1'b0;
  logic         clear = 1'b0;
  logic         start = 1'b0;
  logic         ready;
  logic [127:0] key = '0;
  logic [127:0] block = '0;
  logic         done;
  logic [127:0] result;

  always #(CLK_HALF) clk = ~clk;

  mub_sts_aes u_dut (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_clear(clear),
      .i_start(start),
      .o_ready(ready),
      .i_key  (key),
      .i_block(block),
      .o_done (done),
      .o_block(result)
  );

  // ===========================================================================
  // Checking and watchdog
  // ===========================================================================
  int unsigned errors = 0;
  longint      cyc = 0;
  longint      max_cycles = 100_000;
  string       test_name = "fips";
  string       arg_vec = "";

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
      $fatal(1, "tb_mub_sts_aes failed");
    end
  endtask

  // ===========================================================================
  // Scoreboard
  // ===========================================================================
  // Every accepted block must come out exactly LATENCY clocks later, and the
  // result must stay put until the next one.
  typedef struct {
    logic [127:0] expected;
    longint       accepted;
    string        name;
  } pending_t;

  pending_t     pending_q[$];
  int           done_count = 0;
  logic [127:0] held;
  bit           held_valid = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      held_valid <= 1'b0;
    end else begin
      if (held_valid && !done) check(result === held, "result changed without a done pulse");
      if (done) begin
        if (pending_q.size() == 0) begin
          check(1'b0, "done without an accepted block");
        end else begin
          pending_t p;
          p = pending_q.pop_front();
          check(cyc == p.accepted + LATENCY,
                $sformatf("%s: done %0d clocks after the start, expected %0d", p.name,
                          cyc - p.accepted, LATENCY));
          check(result === p.expected,
                $sformatf("%s: got %032h, expected %032h", p.name, result, p.expected));
        end
        done_count++;
        held       <= result;
        held_valid <= 1'b1;
      end
    end
  end

  // ===========================================================================
  // Driver
  // ===========================================================================
  // Key and block are scrambled outside the start clock, so a core that read
  // them later would fail.
  task automatic send(input logic [127:0] k, input logic [127:0] b, input logic [127:0] c,
                      input string name);
    while (!ready) begin
      key   = {4{$urandom}};
      block = {4{$urandom}};
      @(negedge clk);
    end
    start = 1'b1;
    key   = k;
    block = b;
    pending_q.push_back('{expected: c, accepted: cyc, name: name});
    @(negedge clk);
    start = 1'b0;
    key   = {4{$urandom}};
    block = {4{$urandom}};
  endtask

  task automatic drain();
    int limit;
    limit = 0;
    while (pending_q.size() > 0 && limit < 4 * LATENCY) begin
      @(negedge clk);
      limit++;
    end
    check(pending_q.size() == 0, $sformatf("%0d blocks never finished", pending_q.size()));
  endtask

  task automatic do_reset(input int clocks);
    rst_n = 1'b0;
    repeat (clocks) @(negedge clk);
    rst_n = 1'b1;
  endtask

  // ===========================================================================
  // Tests
  // ===========================================================================
  // FIPS-197 appendix B and appendix C.1
  task automatic test_fips();
    send(128'h2b7e151628aed2a6abf7158809cf4f3c, 128'h3243f6a8885a308d313198a2e0370734,
         128'h3925841d02dc09fbdc118597196a0b32, "FIPS-197 B");
    check(!ready, "ready in the clock after a start");
    drain();
    repeat (5) @(negedge clk);
    check(result === 128'h3925841d02dc09fbdc118597196a0b32, "result not held while idle");
    send(128'h000102030405060708090a0b0c0d0e0f, 128'h00112233445566778899aabbccddeeff,
         128'h69c4e0d86a7b0430d8cdb78070b4c55a, "FIPS-197 C.1");
    drain();
    check(done_count == 2, $sformatf("%0d results for 2 blocks", done_count));
  endtask

  // Blocks back to back, then with random gaps, from the vector file
  task automatic test_vectors();
    int           fd;
    int           code;
    int           count;
    longint       first;
    logic [127:0] k;
    logic [127:0] b;
    logic [127:0] c;
    logic [127:0] k_q[$];
    logic [127:0] b_q[$];
    logic [127:0] c_q[$];
    fd = $fopen({arg_vec, "/aes.hex"}, "r");
    if (fd == 0) begin
      check(1'b0, {"cannot open ", arg_vec, "/aes.hex"});
      return;
    end
    while (!$feof(fd)) begin
      code = $fscanf(fd, "%h %h %h\n", k, b, c);
      if (code == 3) begin
        k_q.push_back(k);
        b_q.push_back(b);
        c_q.push_back(c);
      end else if (code != -1) begin
        check(1'b0, $sformatf("unparsed line %0d of aes.hex", k_q.size() + 1));
        break;
      end
    end
    $fclose(fd);
    count = k_q.size();
    check(count >= 8, $sformatf("%0d vectors read", count));

    // Back to back: one block every INTERVAL clocks
    first = cyc;
    for (int i = 0; i < count / 2; i++) send(k_q[i], b_q[i], c_q[i], $sformatf("vector %0d", i));
    check(cyc - first == longint'(INTERVAL) * (count / 2 - 1) + 1,
          $sformatf("%0d back-to-back blocks took %0d clocks", count / 2, cyc - first));
    drain();

    for (int i = count / 2; i < count; i++) begin
      repeat ($urandom_range(0, 3) == 0 ? 0 : $urandom_range(1, 14)) @(negedge clk);
      send(k_q[i], b_q[i], c_q[i], $sformatf("vector %0d", i));
    end
    drain();
    check(done_count == count, $sformatf("%0d results for %0d blocks", done_count, count));
    $display("vectors: %0d blocks checked", done_count);
  endtask

  // Reset or clear in every round of a block, then a clean block. A start in
  // the clock of a clear must be dropped. A clear stops at the last round,
  // because the result is out in the clock after it.
  task automatic test_cut(input bit by_clear);
    string how;
    int    last;
    how  = by_clear ? "clear" : "reset";
    last = by_clear ? LATENCY - 2 : LATENCY;
    for (int at = 0; at <= last; at++) begin
      send(128'h2b7e151628aed2a6abf7158809cf4f3c, 128'h3243f6a8885a308d313198a2e0370734,
           128'h3925841d02dc09fbdc118597196a0b32, $sformatf("%s at %0d", how, at));
      repeat (at) @(negedge clk);
      pending_q.delete();
      if (by_clear) begin
        clear = 1'b1;
        start = (at % 2 == 0);
      end else begin
        rst_n = 1'b0;
      end
      @(negedge clk);
      check(!done, $sformatf("done in the %s clock, %s at %0d", how, how, at));
      clear = 1'b0;
      start = 1'b0;
      rst_n = 1'b1;
      check(ready, $sformatf("not ready after the %s at %0d", how, at));
      repeat (2 * LATENCY) begin
        @(negedge clk);
        check(!done, $sformatf("done after the %s at %0d", how, at));
      end
      send(128'h000102030405060708090a0b0c0d0e0f, 128'h00112233445566778899aabbccddeeff,
           128'h69c4e0d86a7b0430d8cdb78070b4c55a, $sformatf("after the %s at %0d", how, at));
      drain();
    end
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================
  initial begin
    int seed;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("vec=%s", arg_vec));

    do_reset(4);
    @(negedge clk);
    case (test_name)
      "fips":    test_fips();
      "vectors": test_vectors();
      "reset":   test_cut(1'b0);
      "clear":   test_cut(1'b1);
      default: begin
        errors++;
        $display("ERROR: unknown test %s", test_name);
      end
    endcase
    repeat (20) @(negedge clk);
    check(pending_q.size() == 0, "blocks left in the scoreboard");
    finish_test();
  end

endmodule
