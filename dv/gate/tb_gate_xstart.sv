// =============================================================================
// tb_gate_xstart.sv : synthesized top leaving reset from X
// =============================================================================

module tb_gate_xstart;

  timeunit 1ns; timeprecision 1ps;

  import mub_pkg::*;

  localparam real CLOCK_PERIOD = 3.0048;
  parameter int RESET_CLOCKS = 8;
  localparam int IDLE_CLOCKS = 64;
  localparam int MAX_CLOCKS = 1000;
  localparam int CONTROLS = 10;

  // ===========================================================================
  // Ports
  // ===========================================================================
  logic                         clk;
  logic                         rst_n;
  logic                         psel;
  logic                         penable;
  logic                         pwrite;
  logic [      11:0]            paddr;
  logic [      31:0]            pwdata;
  logic [       3:0]            pstrb;
  logic [       2:0]            pprot;
  // Read and receive data are not checked, as they carry no control
  /* verilator lint_off UNUSEDSIGNAL */
  logic [      31:0]            prdata;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                         pready;
  logic                         pslverr;
  logic                         irq;
  logic                         tx_tvalid;
  logic                         tx_tready;
  logic [      31:0]            tx_tdata;
  logic [       3:0]            tx_tkeep;
  logic                         tx_tlast;
  logic                         rx_tvalid;
  logic                         rx_tready;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [      31:0]            rx_tdata;
  logic [       3:0]            rx_tkeep;
  logic                         rx_tlast;
  logic                         rx_tuser;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [ LANES-1:0][ADC_W-1:0] adc_re;
  logic [ LANES-1:0][ADC_W-1:0] adc_im;
  logic [ LANES-1:0]            dac_valid;
  logic [ LANES-1:0][DAC_W-1:0] dac_re;
  logic [ LANES-1:0][DAC_W-1:0] dac_im;
  logic [GAIN_W-1:0]            gain;
  logic                         ant_sel;
  logic                         rf_tx_en;
  logic                         rf_rx_en;

  initial begin
    clk = 1'b0;
    forever #(CLOCK_PERIOD / 2.0) clk = ~clk;
  end

  mub_top u_dut (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_psel     (psel),
      .i_penable  (penable),
      .i_pwrite   (pwrite),
      .i_paddr    (paddr),
      .i_pwdata   (pwdata),
      .i_pstrb    (pstrb),
      .i_pprot    (pprot),
      .o_prdata   (prdata),
      .o_pready   (pready),
      .o_pslverr  (pslverr),
      .o_irq      (irq),
      .i_tx_tvalid(tx_tvalid),
      .o_tx_tready(tx_tready),
      .i_tx_tdata (tx_tdata),
      .i_tx_tkeep (tx_tkeep),
      .i_tx_tlast (tx_tlast),
      .o_rx_tvalid(rx_tvalid),
      .i_rx_tready(rx_tready),
      .o_rx_tdata (rx_tdata),
      .o_rx_tkeep (rx_tkeep),
      .o_rx_tlast (rx_tlast),
      .o_rx_tuser (rx_tuser),
      .i_adc_re   (adc_re),
      .i_adc_im   (adc_im),
      .o_dac_valid(dac_valid),
      .o_dac_re   (dac_re),
      .o_dac_im   (dac_im),
      .o_gain     (gain),
      .o_ant_sel  (ant_sel),
      .o_rf_tx_en (rf_tx_en),
      .o_rf_rx_en (rf_rx_en)
  );

  // ===========================================================================
  // Control outputs
  // ===========================================================================
  string        names           [CONTROLS];
  logic  [63:0] values          [CONTROLS];
  int           first_known     [CONTROLS];
  int           error_count = 0;

  initial begin
    names = '{
        "o_pready",
        "o_pslverr",
        "o_irq",
        "o_tx_tready",
        "o_rx_tvalid",
        "o_dac_valid",
        "o_rf_tx_en",
        "o_rf_rx_en",
        "o_gain",
        "o_ant_sel"
    };
  end

  always_comb begin
    values[0] = 64'(pready);
    values[1] = 64'(pslverr);
    values[2] = 64'(irq);
    values[3] = 64'(tx_tready);
    values[4] = 64'(rx_tvalid);
    values[5] = 64'(dac_valid);
    values[6] = 64'(rf_tx_en);
    values[7] = 64'(rf_rx_en);
    values[8] = 64'(gain);
    values[9] = 64'(ant_sel);
  end

  function automatic bit control_known(int index);
    case (index)
      5:       return !$isunknown(dac_valid);
      8:       return !$isunknown(gain);
      default: return !$isunknown(values[index][0]);
    endcase
  endfunction

  task automatic fail(string message);
    error_count++;
    $error("%s", message);
  endtask

  // Reset values that the interface gives for the clocks of reset
  task automatic check_reset_values(string when);
    if (pready !== 1'b0) fail($sformatf("%s: o_pready is %b", when, pready));
    if (tx_tready !== 1'b0) fail($sformatf("%s: o_tx_tready is %b", when, tx_tready));
    if (rx_tvalid !== 1'b0) fail($sformatf("%s: o_rx_tvalid is %b", when, rx_tvalid));
    if (dac_valid !== '0) fail($sformatf("%s: o_dac_valid is %b", when, dac_valid));
    if (dac_re !== '0 || dac_im !== '0)
      fail($sformatf("%s: DAC samples %h %h", when, dac_re, dac_im));
    if (irq !== 1'b0) fail($sformatf("%s: o_irq is %b", when, irq));
    if (rf_tx_en !== 1'b0) fail($sformatf("%s: o_rf_tx_en is %b", when, rf_tx_en));
    if (rf_rx_en !== 1'b0) fail($sformatf("%s: o_rf_rx_en is %b", when, rf_rx_en));
  endtask

  task automatic check_known(string when);
    for (int index = 0; index < CONTROLS; index++) begin
      if (!control_known(index)) begin
        fail($sformatf("%s: %s is unknown (%h)", when, names[index], values[index]));
      end
    end
  endtask

  // ===========================================================================
  // Watchdog
  // ===========================================================================
  initial begin
    repeat (MAX_CLOCKS) @(posedge clk);
    $display("TEST FAILED");
    $fatal(1, "watchdog: %0d clocks passed", MAX_CLOCKS);
  end

  // ===========================================================================
  // Sequence
  // ===========================================================================
  // Only the reset and the handshake inputs are known. Data inputs stay X, so
  // that no control output may depend on them while idle.
  initial begin
    rst_n     = 1'b0;
    psel      = 1'b0;
    penable   = 1'b0;
    pwrite    = 1'b0;
    paddr     = 'x;
    pwdata    = 'x;
    pstrb     = 'x;
    pprot     = 'x;
    tx_tvalid = 1'b0;
    tx_tdata  = 'x;
    tx_tkeep  = 'x;
    tx_tlast  = 'x;
    rx_tready = 1'b0;
    adc_re    = '0;
    adc_im    = '0;
    for (int index = 0; index < CONTROLS; index++) begin
      first_known[index] = -1;
    end

    for (int clock = 1; clock <= RESET_CLOCKS; clock++) begin
      @(posedge clk);
      #(CLOCK_PERIOD / 4.0);
      for (int index = 0; index < CONTROLS; index++) begin
        if (first_known[index] < 0 && control_known(index)) begin
          first_known[index] = clock;
        end
      end
    end

    // the clock in which the reset rises
    rst_n = 1'b1;
    check_reset_values("clock in which i_rst_n rises");
    check_known("clock in which i_rst_n rises");

    for (int clock = 1; clock <= IDLE_CLOCKS; clock++) begin
      @(posedge clk);
      #(CLOCK_PERIOD / 4.0);
      check_known($sformatf("idle clock %0d after reset", clock));
    end

    for (int index = 0; index < CONTROLS; index++) begin
      $display("%s known after reset clock %0d, value %h", names[index], first_known[index],
               values[index]);
    end
    if (error_count == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED");
      $fatal(1, "%0d errors", error_count);
    end
  end

endmodule
