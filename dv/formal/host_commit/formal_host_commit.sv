// =============================================================================
// formal_host_commit.sv : bank commit and frame generation proof
// =============================================================================

module formal_host_commit
  import mub_pkg::*;
  import mub_reg_pkg::*;
(
    input logic                       i_clk,
    input mub_cfg_s                   shadow,
    input mub_host_cmd_s              cmd,
    input logic          [SIDX_W-1:0] tx_time,
    input logic          [SIDX_W-1:0] time_load,
    input logic          [SIDX_W-1:0] commit_time,
    input mub_tx_stat_s               tx_stat,
    input mub_acq_evt_s               acq_evt,
    input mub_rx_evt_s                rx_evt
);

  // ===========================================================================
  // Reset and device time
  // ===========================================================================
  logic              init_r = 1'b1;
  logic              up_r = 1'b0;
  logic              rst_n;
  logic [SIDX_W-1:0] sidx_r;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
    up_r   <= !init_r;
  end

  assign rst_n = !init_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n) sidx_r <= '0;
    else if (cmd.time_load) sidx_r <= time_load;
    else sidx_r <= sidx_r + SIDX_W'(LANES);
  end

  // ===========================================================================
  // Bank and sequencer as connected in the host
  // ===========================================================================
  mub_cfg_s       cfg;
  logic           pending;
  logic           timed;
  logic           apply;
  logic           frame_busy;
  logic           tx_accept;
  logic           acquired;
  mub_tx_cmd_s    tx_cmd;
  mub_rx_cmd_s    rx_cmd;
  mub_seq_state_e state;
  logic           rf_tx_en;
  logic           rf_rx_en;
  logic           txs_push;
  mub_txs_rec_s   txs_rec;
  logic           rx_timeout;
  logic           abort;
  logic           cmd_ignored;

  mub_host_bank u_bank (
      .i_clk        (i_clk),
      .i_rst_n      (rst_n),
      .i_shadow     (shadow),
      .i_commit     (cmd.commit),
      .i_commit_at  (cmd.commit_at),
      .i_commit_time(commit_time),
      .i_sidx       (sidx_r),
      .i_frame_busy (frame_busy),
      .i_tx_accept  (tx_accept),
      .i_acquired   (acquired),
      .o_cfg        (cfg),
      .o_pending    (pending),
      .o_timed      (timed),
      .o_apply      (apply)
  );

  mub_host_seq u_seq (
      .i_clk        (i_clk),
      .i_rst_n      (rst_n),
      .i_cmd        (cmd),
      .i_tx_time    (tx_time),
      .i_time_load  (time_load),
      .i_sidx       (sidx_r),
      .i_cfg        (cfg),
      .i_apply      (apply),
      .o_tx_cmd     (tx_cmd),
      .i_tx_stat    (tx_stat),
      .o_rx_cmd     (rx_cmd),
      .i_acq_evt    (acq_evt),
      .i_rx_evt     (rx_evt),
      .o_frame_busy (frame_busy),
      .o_tx_accept  (tx_accept),
      .o_acquired   (acquired),
      .o_state      (state),
      .o_rf_tx_en   (rf_tx_en),
      .o_rf_rx_en   (rf_rx_en),
      .o_txs_push   (txs_push),
      .o_txs_rec    (txs_rec),
      .o_rx_timeout (rx_timeout),
      .o_abort      (abort),
      .o_cmd_ignored(cmd_ignored)
  );

  // ===========================================================================
  // Reference model
  // ===========================================================================
  // A request in the clock of an application replaces the pending bank only
  // after that bank has been applied.
  // ===========================================================================
  logic                  request;
  logic                  requested_r;
  logic                  timed_r;
  logic                  reached_r;
  logic     [SIDX_W-1:0] target_r;
  logic     [SIDX_W-1:0] since_target;
  mub_cfg_s              bank_r;
  mub_cfg_s              applied_r;
  mub_cfg_s              cfg_prev_r;
  logic                  apply_prev_r;
  logic     [       7:0] rx_gen_r;
  mub_cfg_s              cfg_body;
  logic                  abort_prev_r;
  logic                  rearm_quiet_r;
  logic                  late_r;
  logic                  late_idle_r;
  mub_cfg_s              bank_body;

  assign request      = cmd.commit || cmd.commit_at;
  assign since_target = sidx_r - target_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      requested_r   <= 1'b0;
      timed_r       <= 1'b0;
      reached_r     <= 1'b0;
      target_r      <= '0;
      apply_prev_r  <= 1'b0;
      rx_gen_r      <= '0;
      abort_prev_r  <= 1'b0;
      rearm_quiet_r <= 1'b0;
      late_r        <= 1'b0;
      late_idle_r   <= 1'b0;
    end else begin
      late_r        <= acq_evt.acquired && !rx_cmd.arm;
      late_idle_r   <= acq_evt.acquired && (state == SEQ_IDLE) && (cmd == '0);
      abort_prev_r  <= cmd.abort_all;
      rearm_quiet_r <= (state == SEQ_REARM) && (cmd == '0);
      if (request) begin
        requested_r <= 1'b1;
        timed_r     <= cmd.commit_at;
        reached_r   <= 1'b0;
        target_r    <= commit_time;
        bank_r      <= shadow;
      end else begin
        if (apply) requested_r <= 1'b0;
        if (timed_r && !since_target[SIDX_W-1]) reached_r <= 1'b1;
      end
      apply_prev_r <= apply;
      if (apply) applied_r <= bank_r;
      if (acquired) rx_gen_r <= cfg.gen;
    end
    cfg_prev_r <= cfg;
  end

  always_comb begin
    cfg_body      = cfg;
    cfg_body.gen  = '0;
    bank_body     = applied_r;
    bank_body.gen = '0;
  end

  // ===========================================================================
  // Properties
  // ===========================================================================
  always_comb begin
    if (up_r) begin
      // Only at an application, and then by one
      if (!apply_prev_r) assert (cfg == cfg_prev_r);
      if (apply_prev_r) begin
        assert (cfg.gen == cfg_prev_r.gen + 8'd1);
        assert (cfg_body == bank_body);
      end

      // Never inside a frame, nor with an acquisition or a start
      if (apply) begin
        assert (requested_r);
        assert (!frame_busy && !tx_accept && !acquired && !tx_cmd.start);
        assert (state != SEQ_TX_WAIT && state != SEQ_TX_SEND && state != SEQ_RX_FRAME);
        if (timed_r) assert (reached_r);
      end

      // A free pending bank goes at once
      if (requested_r && (!timed_r || reached_r) && !frame_busy && !tx_accept && !acquired) begin
        assert (apply);
      end

      // A frame keeps the generation it started with
      if (state == SEQ_TX_WAIT || state == SEQ_TX_SEND) assert (txs_rec.gen == cfg.gen);
      if (state == SEQ_RX_FRAME) assert (rx_gen_r == cfg.gen);

      // An abort returns to idle, or re-arms, in the next clock
      if (abort_prev_r) begin
        assert (state == SEQ_IDLE || state == SEQ_REARM);
        assert (rx_cmd.abort && !tx_cmd.start);
      end
      if (rearm_quiet_r) assert (state == SEQ_LISTEN && rx_cmd.arm);

      // An acquisition while not armed is aborted and starts nothing
      if (acquired) assert (rx_cmd.arm);
      if (late_r) assert (rx_cmd.abort);
      if (late_idle_r) assert (state == SEQ_IDLE && !rx_cmd.arm && !frame_busy);

      // Model and bank agree, which makes the proof inductive
      assert (pending == requested_r);
      assert (timed == timed_r);
      if (requested_r) begin
        assert (u_bank.pending_r == bank_r);
        assert (u_bank.commit_sidx_r == target_r);
        assert (u_bank.due_r == reached_r);
      end
      assert (state <= SEQ_REARM);
    end
  end

endmodule
