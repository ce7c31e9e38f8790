// =============================================================================
// mub_top.sv : Mirabilite-UWB baseband top level
// =============================================================================

module mub_top
  import mub_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // APB4 register port
    input  logic        i_psel,
    input  logic        i_penable,
    input  logic        i_pwrite,
    input  logic [11:0] i_paddr,
    input  logic [31:0] i_pwdata,
    input  logic [ 3:0] i_pstrb,
    input  logic [ 2:0] i_pprot,
    output logic [31:0] o_prdata,
    output logic        o_pready,
    output logic        o_pslverr,
    output logic        o_irq,

    // Transmit payload stream
    input  logic        i_tx_tvalid,
    output logic        o_tx_tready,
    input  logic [31:0] i_tx_tdata,
    input  logic [ 3:0] i_tx_tkeep,
    input  logic        i_tx_tlast,

    // Receive payload stream
    output logic        o_rx_tvalid,
    input  logic        i_rx_tready,
    output logic [31:0] o_rx_tdata,
    output logic [ 3:0] o_rx_tkeep,
    output logic        o_rx_tlast,
    output logic        o_rx_tuser,

    // Converters and RF control
    input  logic [ LANES-1:0][ADC_W-1:0] i_adc_re,
    input  logic [ LANES-1:0][ADC_W-1:0] i_adc_im,
    output logic [ LANES-1:0]            o_dac_valid,
    output logic [ LANES-1:0][DAC_W-1:0] o_dac_re,
    output logic [ LANES-1:0][DAC_W-1:0] o_dac_im,
    output logic [GAIN_W-1:0]            o_gain,
    output logic                         o_ant_sel,
    output logic                         o_rf_tx_en,
    output logic                         o_rf_rx_en
);

  // ===========================================================================
  // Inter-unit signals
  // ===========================================================================
  logic          [TIME_W-1:0] dev_time;
  mub_cfg_s                   cfg;
  mub_live_s                  live;
  mub_tx_cmd_s                tx_cmd;
  mub_tx_stat_s               tx_stat;
  mub_rx_cmd_s                rx_cmd;
  mub_acq_evt_s               acq_evt;
  mub_rx_evt_s                rx_evt;
  mub_smp_s                   smp;
  mub_fectl_s                 fectl;
  mub_corr_s                  corr;
  mub_tl_s                    tl;
  mub_est_s                   est;
  mub_win_s                   win;
  mub_fingers_s               fingers;
  mub_ts_s                    ts;
  mub_sym_s                   sym;
  mub_rxhdr_s                 rxhdr;
  mub_cir_req_s               cir_req;
  mub_cir_rsp_s               cir_rsp;
  mub_sts_res_s               sts_check;
  mub_aoa_lag_s               sts_lag;
  mub_sts_res_s               sts_res;
  mub_rx_sts_s                rx_sts;
  mub_sts_key_s               sts_tx;
  mub_sts_key_s               sts_rx;
  mub_sts_ctrl_s              sts_ctrl;
  mub_aoa_ctrl_s              aoa_ctrl;
  mub_aoa_cal_s               aoa_cal;
  mub_aoa_res_s               aoa_res;
  mub_aoa_res_s               rx_aoa;
  logic                       ant_swap;
  logic                       ant_swap_nxt;

  // ===========================================================================
  // Host
  // ===========================================================================
  mub_host u_host (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_psel    (i_psel),
      .i_penable (i_penable),
      .i_pwrite  (i_pwrite),
      .i_paddr   (i_paddr),
      .i_pwdata  (i_pwdata),
      .i_pstrb   (i_pstrb),
      .i_pprot   (i_pprot),
      .o_prdata  (o_prdata),
      .o_pready  (o_pready),
      .o_pslverr (o_pslverr),
      .o_irq     (o_irq),
      .o_time    (dev_time),
      .o_cfg     (cfg),
      .o_live    (live),
      .o_tx_cmd  (tx_cmd),
      .i_tx_stat (tx_stat),
      .o_rx_cmd  (rx_cmd),
      .i_acq_evt (acq_evt),
      .i_rx_evt  (rx_evt),
      .i_ts      (ts),
      .o_sts_tx  (sts_tx),
      .o_sts_rx  (sts_rx),
      .o_sts_ctrl(sts_ctrl),
      .i_sts_res (sts_res),
      .i_rx_sts  (rx_sts),
      .o_aoa_ctrl(aoa_ctrl),
      .i_aoa_cal (aoa_cal),
      .i_ant_swap(ant_swap),
      .i_ant_swap_nxt(ant_swap_nxt),
      .i_rx_aoa  (rx_aoa),
      .o_cir_req (cir_req),
      .i_cir_rsp (cir_rsp),
      .o_ant_sel (o_ant_sel),
      .o_rf_tx_en(o_rf_tx_en),
      .o_rf_rx_en(o_rf_rx_en)
  );


  // ===========================================================================
  // Transmit path
  // ===========================================================================
  mub_tx u_tx (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_cfg      (cfg),
      .i_sts      (sts_tx),
      .i_cmd      (tx_cmd),
      .o_stat     (tx_stat),
      .i_tx_tvalid(i_tx_tvalid),
      .o_tx_tready(o_tx_tready),
      .i_tx_tdata (i_tx_tdata),
      .i_tx_tkeep (i_tx_tkeep),
      .i_tx_tlast (i_tx_tlast),
      .o_dac_valid(o_dac_valid),
      .o_dac_re   (o_dac_re),
      .o_dac_im   (o_dac_im)
  );

  // ===========================================================================
  // Receive path
  // ===========================================================================
  mub_fe u_fe (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_time  (dev_time),
      .i_cfg   (cfg),
      .i_live  (live),
      .i_rx_cmd(rx_cmd),
      .i_adc_re(i_adc_re),
      .i_adc_im(i_adc_im),
      .i_fectl (fectl),
      .i_tl    (tl),
      .o_gain  (o_gain),
      .o_smp   (smp)
  );

  mub_acq u_acq (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_cfg   (cfg),
      .i_live  (live),
      .i_rx_cmd(rx_cmd),
      .i_smp   (smp),
      .i_rxhdr (rxhdr),
      .o_fectl (fectl),
      .o_corr  (corr),
      .o_tl    (tl),
      .o_evt   (acq_evt)
  );

  mub_cir u_cir (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_cfg    (cfg),
      .i_rx_cmd (rx_cmd),
      .i_corr   (corr),
      .i_tl     (tl),
      .i_cir_req(cir_req),
      .o_est    (est),
      .o_win    (win),
      .o_fingers(fingers),
      .o_cir_rsp(cir_rsp)
  );

  mub_fp u_fp (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_cfg   (cfg),
      .i_live  (live),
      .i_rx_cmd(rx_cmd),
      .i_tl    (tl),
      .i_est   (est),
      .i_win   (win),
      .o_ts    (ts)
  );

  mub_sts u_sts (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_cfg     (cfg),
      .i_rx_cmd  (rx_cmd),
      .i_sts     (sts_rx),
      .i_sts_ctrl(sts_ctrl),
      .i_smp     (smp),
      .i_tl      (tl),
      .i_ts      (ts),
      .o_res     (sts_check),
      .o_lag     (sts_lag)
  );

  mub_aoa u_aoa (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_cfg     (cfg),
      .i_rx_cmd  (rx_cmd),
      .i_tl      (tl),
      .i_smp     (smp),
      .i_ctrl    (aoa_ctrl),
      .i_sts_res (sts_check),
      .i_lag     (sts_lag),
      .o_res     (sts_res),
      .o_aoa     (aoa_res),
      .o_cal     (aoa_cal),
      .o_ant_swap(ant_swap),
      .o_ant_swap_nxt(ant_swap_nxt)
  );

  mub_rake u_rake (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_cfg    (cfg),
      .i_rx_cmd (rx_cmd),
      .i_smp    (smp),
      .i_tl     (tl),
      .i_fingers(fingers),
      .i_rxhdr  (rxhdr),
      .o_sym    (sym)
  );

  mub_rx u_rx (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_cfg      (cfg),
      .i_rx_cmd   (rx_cmd),
      .i_tl       (tl),
      .i_est      (est),
      .i_ts       (ts),
      .i_sym      (sym),
      .i_sts_ctr  (sts_rx.v[STS_CTR_W-1:0]),
      .i_sts_res  (sts_res),
      .i_aoa      (aoa_res),
      .o_rxhdr    (rxhdr),
      .o_evt      (rx_evt),
      .o_sts      (rx_sts),
      .o_aoa      (rx_aoa),
      .o_rx_tvalid(o_rx_tvalid),
      .i_rx_tready(i_rx_tready),
      .o_rx_tdata (o_rx_tdata),
      .o_rx_tkeep (o_rx_tkeep),
      .o_rx_tlast (o_rx_tlast),
      .o_rx_tuser (o_rx_tuser)
  );

endmodule
