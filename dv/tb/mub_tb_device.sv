// =============================================================================
// mub_tb_device.sv : one device under test and its clock
// =============================================================================

module mub_tb_device (
  mub_tb_dev_if dev
);

  timeunit 1ns;
  timeprecision 1ps;

  mub_top u_dut (
    .i_clk       (dev.clk),
    .i_rst_n     (dev.rst_n),
    .i_psel      (dev.psel),
    .i_penable   (dev.penable),
    .i_pwrite    (dev.pwrite),
    .i_paddr     (dev.paddr),
    .i_pwdata    (dev.pwdata),
    .i_pstrb     (dev.pstrb),
    .i_pprot     (dev.pprot),
    .o_prdata    (dev.prdata),
    .o_pready    (dev.pready),
    .o_pslverr   (dev.pslverr),
    .o_irq       (dev.irq),
    .i_tx_tvalid (dev.tx_tvalid),
    .o_tx_tready (dev.tx_tready),
    .i_tx_tdata  (dev.tx_tdata),
    .i_tx_tkeep  (dev.tx_tkeep),
    .i_tx_tlast  (dev.tx_tlast),
    .o_rx_tvalid (dev.rx_tvalid),
    .i_rx_tready (dev.rx_tready),
    .o_rx_tdata  (dev.rx_tdata),
    .o_rx_tkeep  (dev.rx_tkeep),
    .o_rx_tlast  (dev.rx_tlast),
    .o_rx_tuser  (dev.rx_tuser),
    .i_adc_re    (dev.adc_re),
    .i_adc_im    (dev.adc_im),
    .o_dac_valid (dev.dac_valid),
    .o_dac_re    (dev.dac_re),
    .o_dac_im    (dev.dac_im),
    .o_gain      (dev.gain),
    .o_ant_sel   (dev.ant_sel),
    .o_rf_tx_en  (dev.rf_tx_en),
    .o_rf_rx_en  (dev.rf_rx_en)
  );

  // ===========================================================================
  // Clock
  // ===========================================================================
  // Edges are placed from ideal real instants, so the mean period keeps its
  // ppm offset although each edge is rounded to the time precision. The
  // testbench sets clk_t0 and clk_period at time 0.
  initial begin
    real             next;
    longint unsigned n;
    dev.clk = 1'b0;
    n       = 0;
    #1;
    forever begin
      next = dev.edge_time(n);
      if (next > $realtime) #(next - $realtime);
      dev.cycle = n;
      dev.clk   = 1'b1;
      next      = next + dev.clk_period / 2.0;
      if (next > $realtime) #(next - $realtime);
      dev.clk = 1'b0;
      n++;
    end
  end

endmodule
