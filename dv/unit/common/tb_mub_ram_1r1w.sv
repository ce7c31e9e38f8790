// =============================================================================
// tb_mub_ram_1r1w.sv : RAM wrapper testbench in both builds
// =============================================================================

module tb_mub_ram_1r1w;

  // ===========================================================================
  // Constants
  // ===========================================================================
  // 64 x 32 stays in flops. 384 x 80 takes three macro rows of two columns.
  localparam int FLOP_DEPTH = 64;
  localparam int FLOP_WIDTH = 32;
  localparam int MACRO_DEPTH = 384;
  localparam int MACRO_WIDTH = 80;
  localparam int CLOCKS = 20_000;
  localparam int MIN_READS = 5_000;
  localparam longint MAX_CYCLES = 100_000;

  // ===========================================================================
  // Clock and reset
  // ===========================================================================
  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  longint cyc = 0;

  always #1.5024 clk = ~clk;

  always @(posedge clk) cyc <= cyc + 1;

  // ===========================================================================
  // RAMs under test
  // ===========================================================================
  logic        plant_flops = 1'b0;
  logic        plant_macro = 1'b0;
  int unsigned flop_reads;
  int unsigned flop_errors;
  int unsigned macro_reads;
  int unsigned macro_errors;

  tb_ram_lane #(
      .DEPTH(FLOP_DEPTH),
      .WIDTH(FLOP_WIDTH)
  ) u_flops (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .i_plant (plant_flops),
      .o_reads (flop_reads),
      .o_errors(flop_errors)
  );

  tb_ram_lane #(
      .DEPTH(MACRO_DEPTH),
      .WIDTH(MACRO_WIDTH)
  ) u_macro (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .i_plant (plant_macro),
      .o_reads (macro_reads),
      .o_errors(macro_errors)
  );

  // ===========================================================================
  // Checking and watchdog
  // ===========================================================================
  int unsigned errors = 0;

  task automatic check(input bit ok, input string msg);
    if (!ok) begin
      errors++;
      $display("ERROR at cycle %0d: %s", cyc, msg);
    end
  endtask

  task automatic finish_test();
    check(flop_errors == 0, $sformatf("%0d wrong reads in the flop build", flop_errors));
    check(macro_errors == 0, $sformatf("%0d wrong reads in the macro build", macro_errors));
    check(flop_reads >= MIN_READS, $sformatf("only %0d reads checked in the flop build", flop_reads));
    check(macro_reads >= MIN_READS,
          $sformatf("only %0d reads checked in the macro build", macro_reads));
    $display("reads checked: %0d in flops, %0d in macros", flop_reads, macro_reads);
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED (%0d errors)", errors);
      $fatal(1, "tb_mub_ram_1r1w failed");
    end
  endtask

  always @(negedge clk) begin
    if (cyc > MAX_CYCLES) begin
      errors++;
      $display("ERROR: cycle watchdog expired at %0d", cyc);
      finish_test();
    end
  end

  // ===========================================================================
  // Sequence
  // ===========================================================================
  // +plant=flops or +plant=macro writes and reads one address in one clock
  // halfway through the traffic.
  string plant;

  initial begin
    if (!$value$plusargs("plant=%s", plant)) begin
      plant = "none";
    end
    check(plant inside {"none", "flops", "macro"}, {"unknown +plant=", plant});

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    repeat (CLOCKS / 2) @(posedge clk);
    plant_flops <= (plant == "flops");
    plant_macro <= (plant == "macro");
    @(posedge clk);
    plant_flops <= 1'b0;
    plant_macro <= 1'b0;

    repeat (CLOCKS / 2) @(posedge clk);
    finish_test();
  end

endmodule
