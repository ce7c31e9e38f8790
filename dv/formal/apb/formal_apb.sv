// =============================================================================
// formal_apb.sv : APB4 response proof on the host unit
// =============================================================================

module formal_apb
  import mub_pkg::*;
  import mub_reg_pkg::*;
(
    input logic                i_clk,
    input logic                rst_in,
    input logic                psel,
    input logic                penable,
    input logic                pwrite,
    input logic         [11:0] paddr,
    input logic         [31:0] pwdata,
    input logic         [ 3:0] pstrb,
    input logic         [ 2:0] pprot,
    input mub_tx_stat_s        tx_stat,
    input mub_acq_evt_s        acq_evt,
    input mub_rx_evt_s         rx_evt,
    input mub_ts_s             ts,
    input mub_aoa_cal_s        aoa_cal,
    input logic                ant_swap,
    input logic                ant_swap_nxt,
    input mub_aoa_res_s        rx_aoa,
    input mub_cir_rsp_s        cir_rsp
);

  // ===========================================================================
  // Reset
  // ===========================================================================
  // Reset is asserted in the first clock and may be asserted again at any time
  logic init_r = 1'b1;
  logic rst_n;
  logic rst_n_prev_r;

  always_ff @(posedge i_clk) begin
    init_r       <= 1'b0;
    rst_n_prev_r <= rst_n;
  end

  assign rst_n = !init_r && rst_in;

  logic         [      31:0] prdata;
  logic                      pready;
  logic                      pslverr;
  logic                      irq;
  logic         [TIME_W-1:0] time_now;
  mub_cfg_s                  cfg;
  mub_live_s                 live;
  mub_tx_cmd_s               tx_cmd;
  mub_rx_cmd_s               rx_cmd;
  logic                      ant_sel;
  logic                      rf_tx_en;
  logic                      rf_rx_en;
  mub_cir_req_s              cir_req;

  mub_host dut (
      .i_clk     (i_clk),
      .i_rst_n   (rst_n),
      .i_psel    (psel),
      .i_penable (penable),
      .i_pwrite  (pwrite),
      .i_paddr   (paddr),
      .i_pwdata  (pwdata),
      .i_pstrb   (pstrb),
      .i_pprot   (pprot),
      .o_prdata  (prdata),
      .o_pready  (pready),
      .o_pslverr (pslverr),
      .o_irq     (irq),
      .o_time    (time_now),
      .o_cfg     (cfg),
      .o_live    (live),
      .o_tx_cmd  (tx_cmd),
      .i_tx_stat (tx_stat),
      .o_rx_cmd  (rx_cmd),
      .i_acq_evt (acq_evt),
      .i_rx_evt  (rx_evt),
      .i_ts      (ts),
      .i_aoa_cal (aoa_cal),
      .i_ant_swap(ant_swap),
      .i_ant_swap_nxt(ant_swap_nxt),
      .i_rx_aoa  (rx_aoa),
      .o_cir_req (cir_req),
      .i_cir_rsp (cir_rsp),
      .o_ant_sel (ant_sel),
      .o_rf_tx_en(rf_tx_en),
      .o_rf_rx_en(rf_rx_en)
  );

  // ===========================================================================
  // Properties
  // ===========================================================================
  always_comb begin
    // PREADY and PSLVERR only in an access phase, and never in reset
    if (pready) assert (psel && penable && rst_n && rst_n_prev_r);
    if (pslverr) assert (pready);

    // No wait state once out of reset, except in a CIR_RE read, whose bound
    // is proved on the register block with the read port's latency
    if (psel && penable && rst_n && rst_n_prev_r) begin
      if (pwrite || paddr[11:2] != REG_CIR_RE[11:2]) assert (pready);
    end

    // Read data is zero unless a read completes without error
    if (!(pready && !pwrite && !pslverr)) assert (prdata == '0);

    // Bits 5:0 of the device time are always zero
    if (rst_n_prev_r) assert (time_now[5:0] == '0);
  end

endmodule
