// =============================================================================
// mub_host.sv : host unit with registers, banks, sequencer and time
// =============================================================================

module mub_host
  import mub_pkg::*;
  import mub_reg_pkg::*;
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

    // Time and settings
    output logic      [TIME_W-1:0] o_time,
    output mub_cfg_s               o_cfg,
    output mub_live_s              o_live,

    // Transmit and receive control
    output mub_tx_cmd_s  o_tx_cmd,
    input  mub_tx_stat_s i_tx_stat,
    output mub_rx_cmd_s  o_rx_cmd,
    input  mub_acq_evt_s i_acq_evt,
    input  mub_rx_evt_s  i_rx_evt,
    input  mub_ts_s      i_ts,

    // STS keys, settings and results
    output mub_sts_key_s  o_sts_tx,
    output mub_sts_key_s  o_sts_rx,
    output mub_sts_ctrl_s o_sts_ctrl,
    // Only the pass flag of a check result is used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  mub_sts_res_s  i_sts_res,
    /* verilator lint_on UNUSEDSIGNAL */
    input  mub_rx_sts_s   i_rx_sts,

    // Angle of arrival
    output mub_aoa_ctrl_s o_aoa_ctrl,
    input  mub_aoa_cal_s  i_aoa_cal,
    input  logic          i_ant_swap,
    input  logic          i_ant_swap_nxt,
    input  mub_aoa_res_s  i_rx_aoa,

    // Channel estimate readout
    output mub_cir_req_s o_cir_req,
    input  mub_cir_rsp_s i_cir_rsp,

    // RF control
    output logic o_ant_sel,
    output logic o_rf_tx_en,
    output logic o_rf_rx_en
);

  // ===========================================================================
  // Internal signals
  // ===========================================================================
  mub_cfg_s                     shadow;
  mub_sts_bank_s                sts_shadow;
  mub_sts_key_s                 sts_tx;
  mub_sts_key_s                 sts_rx;
  logic                         sts_ready;
  logic                         tx_advance;
  logic            [       1:0] tx_seg;
  logic                         tx_sts_key;
  logic                         tx_sts_limit;
  logic                         rx_result;
  logic                         rx_advance;
  logic                         rx_sts_key;
  logic                         rx_sts_limit;
  logic                         rx_ok_r;
  logic                         rx_ready_r;
  logic            [       1:0] rx_seg_r;
  mub_cfg_s                     cfg;
  mub_host_times_s              times;
  mub_host_cmd_s                cmd;
  mub_host_evt_s                evt;
  mub_host_view_s               view;
  mub_seq_state_e               state;
  mub_txs_rec_s                 txs_rec;
  mub_txs_rec_s                 txs_head;
  logic            [       3:0] txs_count;
  logic                         txs_push;
  logic                         txs_overflow;
  logic                         pending;
  logic                         timed;
  logic                         apply;
  logic                         frame_busy;
  logic                         tx_accept;
  logic                         acquired;
  mub_acq_evt_s                 acq_evt;
  logic                         rx_frame_nxt;
  logic                         ant_sel_nxt;
  logic                         ant_sel_r;
  logic                         rf_tx_en;
  logic                         rf_rx_en;
  logic                         rx_timeout;
  logic                         abort;
  logic                         cmd_ignored;
  logic            [SIDX_W-1:0] sidx_r;

  localparam logic [SIDX_W-1:0] SIDX_STEP = SIDX_W'(LANES);

  // ===========================================================================
  // Device time
  // ===========================================================================
  // Held as the sample index of lane 0, so bits 5:0 of the time stay zero
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) sidx_r <= '0;
    else if (cmd.time_load) sidx_r <= times.time_load;
    else sidx_r <= sidx_r + SIDX_STEP;
  end

  assign o_time = {sidx_r, 6'd0};

  // ===========================================================================
  // Registers
  // ===========================================================================
  mub_host_regs u_regs (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_psel     (i_psel),
      .i_penable  (i_penable),
      .i_pwrite   (i_pwrite),
      .i_paddr    (i_paddr),
      .i_pwdata   (i_pwdata),
      .i_pstrb    (i_pstrb),
      .i_pprot    (i_pprot),
      .o_prdata   (o_prdata),
      .o_pready   (o_pready),
      .o_pslverr  (o_pslverr),
      .o_irq      (o_irq),
      .i_time     (o_time),
      .i_view     (view),
      .i_evt      (evt),
      .i_pkt_ready(i_tx_stat.pkt_ready),
      .i_acq_evt  (acq_evt),
      .i_rx_evt   (i_rx_evt),
      .i_ts       (i_ts),
      .i_rx_sts   (i_rx_sts),
      .i_rx_aoa   (i_rx_aoa),
      .i_aoa_cal  (i_aoa_cal),
      .i_cir_rsp  (i_cir_rsp),
      .o_cir_req  (o_cir_req),
      .o_shadow   (shadow),
      .o_sts_shadow(sts_shadow),
      .o_live     (o_live),
      .o_sts_ctrl (o_sts_ctrl),
      .o_aoa_ctrl (o_aoa_ctrl),
      .o_times    (times),
      .o_cmd      (cmd)
  );

  // ===========================================================================
  // Banks and commit
  // ===========================================================================
  mub_host_bank u_bank (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_shadow     (shadow),
      .i_sts_shadow (sts_shadow),
      .i_commit     (cmd.commit),
      .i_commit_at  (cmd.commit_at),
      .i_commit_time(times.commit_time),
      .i_sidx       (sidx_r),
      .i_frame_busy (frame_busy),
      .i_tx_accept  (tx_accept),
      .i_acquired   (acquired),
      .i_tx_advance (tx_advance),
      .i_tx_seg     (tx_seg),
      .i_rx_advance (rx_advance),
      .i_rx_seg     (rx_seg_r),
      .o_cfg        (cfg),
      .o_sts_tx     (sts_tx),
      .o_sts_rx     (sts_rx),
      .o_sts_ready  (sts_ready),
      .o_pending    (pending),
      .o_timed      (timed),
      .o_apply      (apply),
      .o_ant_sel_nxt(ant_sel_nxt)
  );

  assign o_cfg    = cfg;
  assign o_sts_tx = sts_tx;
  assign o_sts_rx = sts_rx;

  // ===========================================================================
  // STS receive results
  // ===========================================================================
  // The receive path takes the key and counter at the acquisition
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rx_ok_r    <= 1'b0;
      rx_ready_r <= 1'b0;
      rx_seg_r   <= '0;
    end else if (acquired) begin
      rx_ok_r    <= sts_rx.ok;
      rx_ready_r <= sts_ready;
      rx_seg_r   <= cfg.sts_seg;
    end
  end

  // A result that meets the abort of its frame is dropped with the frame
  assign rx_result    = i_sts_res.valid && !o_rx_cmd.abort;
  assign rx_advance   = rx_result && !i_sts_res.fail;
  assign rx_sts_key   = rx_result && !rx_ok_r && !rx_ready_r;
  assign rx_sts_limit = rx_result && !rx_ok_r && rx_ready_r;

  // ===========================================================================
  // Sequencer
  // ===========================================================================
  mub_host_seq u_seq (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_cmd         (cmd),
      .i_tx_time     (times.tx_time),
      .i_time_load   (times.time_load),
      .i_sidx        (sidx_r),
      .i_cfg         (cfg),
      .i_apply       (apply),
      .i_sts_tx_ok   (sts_tx.ok),
      .i_sts_ready   (sts_ready),
      .o_tx_cmd      (o_tx_cmd),
      .i_tx_stat     (i_tx_stat),
      .o_rx_cmd      (o_rx_cmd),
      .i_acq_evt     (i_acq_evt),
      .i_rx_evt      (i_rx_evt),
      .o_frame_busy  (frame_busy),
      .o_tx_accept   (tx_accept),
      .o_acquired    (acquired),
      .o_state       (state),
      .o_rx_frame_nxt(rx_frame_nxt),
      .o_rf_tx_en    (rf_tx_en),
      .o_rf_rx_en    (rf_rx_en),
      .o_txs_push    (txs_push),
      .o_txs_rec     (txs_rec),
      .o_rx_timeout  (rx_timeout),
      .o_abort       (abort),
      .o_cmd_ignored (cmd_ignored),
      .o_tx_advance  (tx_advance),
      .o_tx_seg      (tx_seg),
      .o_sts_key     (tx_sts_key),
      .o_sts_limit   (tx_sts_limit)
  );

  // Registers see only an acquisition that starts a frame
  always_comb begin
    acq_evt          = i_acq_evt;
    acq_evt.acquired = acquired;
  end

  // ===========================================================================
  // TX status FIFO
  // ===========================================================================
  mub_host_txs u_txs (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_push    (txs_push),
      .i_rec     (txs_rec),
      .i_pop     (cmd.txs_pop),
      .o_head    (txs_head),
      .o_count   (txs_count),
      .o_overflow(txs_overflow)
  );

  // ===========================================================================
  // Events and register view
  // ===========================================================================
  always_comb begin
    evt.tx_done      = txs_push && (txs_rec.result == TXS_SENT);
    evt.tx_fail      = txs_push && (txs_rec.result != TXS_SENT);
    evt.rx_timeout   = rx_timeout;
    evt.commit       = apply;
    evt.aborted      = abort;
    evt.txs_overflow = txs_overflow;
    evt.cmd_ignored  = cmd_ignored;
    evt.sts_key      = tx_sts_key || rx_sts_key;
    evt.sts_limit    = tx_sts_limit || rx_sts_limit;

    view.state       = state;
    view.pending     = pending;
    view.timed       = timed;
    view.txs_count   = txs_count;
    view.rf_tx_en    = rf_tx_en;
    view.rf_rx_en    = rf_rx_en;
    view.txs_head    = txs_head;
    view.active      = cfg;
    view.sts_ready   = sts_ready;
    view.sts_tx_ctr  = sts_tx.v[STS_CTR_W-1:0];
    view.sts_rx_ctr  = sts_rx.v[STS_CTR_W-1:0];
  end

  // ===========================================================================
  // RF control
  // ===========================================================================
  // The AoA port swap applies only inside a receive frame, so a TX start
  // that aborts one sends on the frame's own port. The pin is a flop loaded
  // from the next bank port, swap and state, like the two enables.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) ant_sel_r <= 1'b0;
    else ant_sel_r <= ant_sel_nxt ^ (i_ant_swap_nxt && rx_frame_nxt);
  end

  assign o_ant_sel  = ant_sel_r;
  assign o_rf_tx_en = rf_tx_en;
  assign o_rf_rx_en = rf_rx_en;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  // Each attempt starts out of reset, as the reset may be released by the
  // edge that starts it
  // verilog_format: off
  a_time_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && !cmd.time_load |=> sidx_r == $past(sidx_r) + SIDX_STEP);
  // verilog_format: on
  a_no_commit_in_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    apply |-> !frame_busy && !acquired && !o_tx_cmd.start);
  // The transmit path is idle whenever a receive frame is in progress
  a_one_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state == SEQ_RX_FRAME) |-> !i_tx_stat.busy);
  a_tx_on_own_port :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rf_tx_en |-> o_ant_sel == cfg.ant_sel);
  // A check result never meets the start of the next frame
  a_sts_result_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_sts_res.valid |-> !acquired);

  // RF pins against the decodes they replace
  a_rf_tx_en_decode :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rf_tx_en == (state == SEQ_TX_SEND));
  a_rf_rx_en_decode :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rf_rx_en == ((state == SEQ_LISTEN) || (state == SEQ_RX_FRAME) || (state == SEQ_REARM)));
  a_ant_sel_decode :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_ant_sel == (cfg.ant_sel ^ (i_ant_swap && (state == SEQ_RX_FRAME))));

endmodule
