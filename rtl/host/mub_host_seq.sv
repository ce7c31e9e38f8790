// =============================================================================
// mub_host_seq.sv : frame sequencer and delayed transmit
// =============================================================================

module mub_host_seq
  import mub_pkg::*;
  import mub_reg_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic [SIDX_W-1:0] i_tx_time,
    input logic [SIDX_W-1:0] i_time_load,
    input logic [SIDX_W-1:0] i_sidx,
    input logic              i_apply,
    input logic              i_sts_tx_ok,
    input logic              i_sts_ready,

    // Shared structs carry fields that only other parts of the host use
    /* verilator lint_off UNUSEDSIGNAL */
    input mub_host_cmd_s i_cmd,
    input mub_cfg_s      i_cfg,
    input mub_tx_stat_s  i_tx_stat,
    input mub_acq_evt_s  i_acq_evt,
    input mub_rx_evt_s   i_rx_evt,
    /* verilator lint_on UNUSEDSIGNAL */

    output mub_tx_cmd_s o_tx_cmd,
    output mub_rx_cmd_s o_rx_cmd,

    output logic           o_frame_busy,
    output logic           o_tx_accept,
    output logic           o_acquired,
    output mub_seq_state_e o_state,
    output logic           o_rx_frame_nxt,
    output logic           o_rf_tx_en,
    output logic           o_rf_rx_en,

    output logic         o_txs_push,
    output mub_txs_rec_s o_txs_rec,
    output logic         o_rx_timeout,
    output logic         o_abort,
    output logic         o_cmd_ignored,

    // STS start results
    output logic       o_tx_advance,
    output logic [1:0] o_tx_seg,
    output logic       o_sts_key,
    output logic       o_sts_limit
);

  // ===========================================================================
  // Constants
  // ===========================================================================
  // Samples from a clock to the first sample of a frame started in it, and
  // from the clock before, where a delayed start is decided
  localparam int LEAD_AT_START = 3 * TX_LATENCY;
  localparam int LEAD_BEFORE_START = 3 * TX_LATENCY + LANES;
  localparam int PAIR_SHIFT = $clog2(PAIR_SAMPLES);

  localparam logic [8:0] SFD_PAIR_COUNT = 9'(SFD_PAIRS);
  localparam logic [SIDX_W-1:0] LANE_COUNT = SIDX_W'(LANES);

  if (LEAD_BEFORE_START >= PAIR_SAMPLES) begin : g_lead_check
    $error("transmit lead of %0d samples is not below one pair", LEAD_BEFORE_START);
  end

  typedef enum logic [1:0] {
    REPLY_NONE       = 2'd0,
    REPLY_START      = 2'd1,
    REPLY_DROP_LATE  = 2'd2,
    REPLY_DROP_ABORT = 2'd3
  } reply_e;

  // ===========================================================================
  // State
  // ===========================================================================
  mub_seq_state_e              state_r;
  mub_seq_state_e              state_nxt;
  reply_e                      reply_r;
  reply_e                      reply_nxt;
  reply_e                      reply_due_r;
  logic           [SIDX_W-1:0] start_sidx_r;
  logic           [SIDX_W-1:0] start_sidx_nxt;
  logic           [SIDX_W-1:0] sfd_sidx_r;
  logic           [SIDX_W-1:0] sfd_sidx_nxt;
  logic           [       7:0] frame_gen_r;
  logic                        frame_ant_r;
  logic           [      15:0] frame_ant_delay_r;
  logic                        frame_sts_r;
  logic           [SIDX_W-1:0] drop_sfd_sidx_r;
  logic           [       7:0] drop_gen_r;
  logic                        drop_ant_r;
  logic           [      15:0] drop_ant_delay_r;
  logic                        drop_sts_r;
  logic                        start_sts_r;
  logic           [       1:0] start_seg_r;
  logic                        start_ok_r;
  logic                        start_ready_r;
  logic           [      10:0] octets_r;
  logic           [      10:0] octets_nxt;
  logic           [      31:0] listen_left_r;
  logic           [      31:0] listen_left_nxt;
  logic           [      23:0] turnaround_left_r;
  logic           [      23:0] turnaround_left_nxt;
  logic                        rx_continuous_r;
  logic                        rx_continuous_nxt;
  logic                        stop_r;
  logic                        stop_nxt;
  mub_tx_cmd_s                 tx_cmd_r;
  mub_tx_cmd_s                 tx_cmd_nxt;
  logic                        rx_abort_r;
  logic                        rx_abort_nxt;
  logic                        restart_r;
  logic                        restart_nxt;
  logic                        rf_tx_en_r;
  logic                        rf_rx_en_r;

  // ===========================================================================
  // Delayed start arithmetic
  // ===========================================================================
  logic           [       8:0] pairs_to_sfd;
  logic           [SIDX_W-1:0] lead_before_start;
  logic           [SIDX_W-1:0] lead_at_start;
  logic           [SIDX_W-1:0] wait_diff;
  logic                        wait_late;
  logic                        wait_go;

  // Both leads are below one pair, so the pairs and the lead are joined
  // without an adder
  assign pairs_to_sfd = {1'b0, i_cfg.n_rep} + SFD_PAIR_COUNT;
  assign lead_before_start = SIDX_W'({pairs_to_sfd, PAIR_SHIFT'(LEAD_BEFORE_START)});
  assign lead_at_start = SIDX_W'({pairs_to_sfd, PAIR_SHIFT'(LEAD_AT_START)});

  // A load of the device time postpones the decision by one clock
  assign wait_diff = start_sidx_r - i_sidx;
  assign wait_late = (state_r == SEQ_TX_WAIT) && !i_cmd.time_load && wait_diff[SIDX_W-1];
  assign wait_go   = (state_r == SEQ_TX_WAIT) && !i_cmd.time_load && !wait_diff[SIDX_W-1]
    && (wait_diff < LANE_COUNT);

  // ===========================================================================
  // Command selection
  // ===========================================================================
  logic tx_request;
  logic tx_state_ok;
  logic tx_accept;
  logic rx_start_ok;
  logic rx_active;
  logic rx_arm;
  logic acquired;
  logic acquired_late;
  logic result_now;
  logic result_refused;
  logic push_nxt;
  mub_txs_result_e push_result;
  logic [10:0] push_octets;
  logic [10:0] result_octets;

  assign tx_request = (i_cmd.tx_start || i_cmd.tx_start_at) && !i_cmd.abort_all;
  assign tx_state_ok = (state_r != SEQ_TX_WAIT) && (state_r != SEQ_TX_SEND);
  assign tx_accept = tx_request && tx_state_ok;
  assign rx_start_ok = (state_r == SEQ_IDLE) || (state_r == SEQ_TURN);
  assign rx_active = (state_r == SEQ_LISTEN) || (state_r == SEQ_RX_FRAME) || (state_r == SEQ_REARM);
  assign rx_arm = (state_r == SEQ_LISTEN) || ((state_r == SEQ_RX_FRAME) && rx_continuous_r);

  // The acquisition unit decides on the arm of the clock before its event,
  // so an event can arrive in the clock after listening ended. Such an event
  // starts no frame and its receive path is aborted in the next clock.
  assign acquired      = i_acq_evt.acquired && rx_arm;
  assign acquired_late = i_acq_evt.acquired && !rx_arm;

  // The transmit path answers a start or drop in the clock after it
  assign result_now = (reply_due_r == REPLY_START) && i_tx_stat.result_valid;
  assign result_refused = result_now && (i_tx_stat.result != TXR_OK);
  assign result_octets = (i_tx_stat.result == TXR_NO_PACKET) ? '0 : i_tx_stat.octets;

  function automatic mub_txs_result_e refusal(input mub_tx_result_e result);
    return (result == TXR_BAD_LEN) ? TXS_BAD_LEN : TXS_NO_PACKET;
  endfunction

  // ===========================================================================
  // Next state
  // ===========================================================================
  always_comb begin
    state_nxt           = state_r;
    reply_nxt           = REPLY_NONE;
    start_sidx_nxt      = start_sidx_r;
    sfd_sidx_nxt        = sfd_sidx_r;
    octets_nxt          = octets_r;
    listen_left_nxt     = listen_left_r;
    turnaround_left_nxt = turnaround_left_r;
    rx_continuous_nxt   = rx_continuous_r;
    stop_nxt            = stop_r;
    tx_cmd_nxt          = '0;
    rx_abort_nxt        = 1'b0;
    push_nxt            = 1'b0;
    push_result         = TXS_SENT;
    push_octets         = octets_r;
    o_rx_timeout        = 1'b0;
    o_cmd_ignored       = 1'b0;

    // Drop results arrive in the clock after the drop, in any state
    if ((reply_due_r == REPLY_DROP_LATE) || (reply_due_r == REPLY_DROP_ABORT)) begin
      push_nxt    = 1'b1;
      push_result = (reply_due_r == REPLY_DROP_LATE) ? TXS_LATE : TXS_ABORTED;
      push_octets = result_octets;
    end

    case (state_r)
      // An STS frame holds no packet, so it is never dropped
      SEQ_TX_WAIT: begin
        if (wait_late) begin
          tx_cmd_nxt.drop = !frame_sts_r;
          reply_nxt       = REPLY_DROP_LATE;
          state_nxt       = SEQ_IDLE;
        end else if (wait_go) begin
          tx_cmd_nxt.start = 1'b1;
          tx_cmd_nxt.lane  = wait_diff[1:0];
          reply_nxt        = REPLY_START;
          state_nxt        = SEQ_TX_SEND;
        end
      end

      SEQ_TX_SEND: begin
        if (result_refused) begin
          push_nxt    = 1'b1;
          push_result = refusal(i_tx_stat.result);
          push_octets = result_octets;
          state_nxt   = SEQ_IDLE;
        end else if (i_tx_stat.done) begin
          push_nxt    = 1'b1;
          push_result = TXS_SENT;
          if (!i_cfg.turnaround_en) begin
            state_nxt = SEQ_IDLE;
          end else if (i_cfg.turnaround_delay == '0) begin
            state_nxt         = SEQ_LISTEN;
            listen_left_nxt   = i_cfg.listen_timeout;
            rx_continuous_nxt = i_cfg.rx_continuous;
          end else begin
            state_nxt    = SEQ_TURN;
            turnaround_left_nxt = i_cfg.turnaround_delay;
          end
        end
        if (result_now) octets_nxt = result_octets;
      end

      SEQ_TURN: begin
        if (turnaround_left_r == 24'd1) begin
          state_nxt         = SEQ_LISTEN;
          listen_left_nxt   = i_cfg.listen_timeout;
          rx_continuous_nxt = i_cfg.rx_continuous;
        end
        turnaround_left_nxt = turnaround_left_r - 24'd1;
      end

      SEQ_REARM: begin
        state_nxt         = SEQ_LISTEN;
        listen_left_nxt   = i_cfg.listen_timeout;
        rx_continuous_nxt = i_cfg.rx_continuous;
      end

      SEQ_LISTEN: begin
        if (acquired) begin
          state_nxt = SEQ_RX_FRAME;
        end else if (listen_left_r == 32'd1) begin
          state_nxt    = SEQ_IDLE;
          o_rx_timeout = 1'b1;
        end
        if (listen_left_r > 32'd1) listen_left_nxt = listen_left_r - 32'd1;
      end

      // A continuous receiver may acquire the next frame in the clock that
      // ends this one, and that frame then starts at once
      SEQ_RX_FRAME: begin
        if (i_acq_evt.sfd_timeout || i_acq_evt.released || i_rx_evt.hdr_err) begin
          listen_left_nxt = i_cfg.listen_timeout;
          if (stop_r) state_nxt = SEQ_IDLE;
          else if (rx_continuous_r && acquired) state_nxt = SEQ_RX_FRAME;
          else if (rx_continuous_r || i_acq_evt.sfd_timeout) state_nxt = SEQ_LISTEN;
          else state_nxt = SEQ_IDLE;
        end
      end

      SEQ_IDLE: ;
      default:  ;
    endcase

    // Receive commands
    if (i_cmd.rx_start && !i_cmd.abort_all && !tx_request) begin
      if (rx_start_ok) begin
        state_nxt         = SEQ_LISTEN;
        listen_left_nxt   = i_cfg.listen_timeout;
        rx_continuous_nxt = i_cfg.rx_continuous;
      end else begin
        o_cmd_ignored = 1'b1;
      end
    end else if (i_cmd.rx_stop && !i_cmd.abort_all && !tx_request) begin
      case (state_r)
        SEQ_TX_WAIT, SEQ_TX_SEND: o_cmd_ignored = 1'b1;
        SEQ_RX_FRAME, SEQ_LISTEN: begin
          rx_continuous_nxt = 1'b0;
          stop_nxt          = 1'b1;
          if (state_nxt == SEQ_LISTEN) state_nxt = SEQ_IDLE;
        end
        SEQ_IDLE, SEQ_TURN, SEQ_REARM: state_nxt = SEQ_IDLE;
        default: state_nxt = SEQ_IDLE;
      endcase
    end

    // Transmit commands take priority over the receiver
    if (tx_request) begin
      if (tx_accept) begin
        rx_abort_nxt = rx_active;
        if (i_cmd.tx_start_at) begin
          start_sidx_nxt = i_tx_time - lead_before_start;
          sfd_sidx_nxt   = i_tx_time;
          state_nxt      = SEQ_TX_WAIT;
        end else begin
          tx_cmd_nxt.start = 1'b1;
          tx_cmd_nxt.lane  = 2'd0;
          reply_nxt        = REPLY_START;
          state_nxt        = SEQ_TX_SEND;

          // SFD time of the start clock, which follows a load in this clock
          if (i_cmd.time_load) sfd_sidx_nxt = i_time_load + lead_at_start;
          else sfd_sidx_nxt = i_sidx + lead_before_start;
        end
        octets_nxt = '0;
      end else begin
        o_cmd_ignored = 1'b1;
      end
    end

    // Late acquisition
    if (acquired_late) rx_abort_nxt = 1'b1;

    // Abort is accepted in every state
    if (i_cmd.abort_all) begin
      tx_cmd_nxt   = '0;
      reply_nxt    = REPLY_NONE;
      rx_abort_nxt = 1'b1;
      state_nxt    = i_cfg.rx_rearm ? SEQ_REARM : SEQ_IDLE;
      case (state_r)
        SEQ_TX_WAIT: begin
          tx_cmd_nxt.drop = !frame_sts_r;
          reply_nxt       = REPLY_DROP_ABORT;
        end
        SEQ_TX_SEND: begin
          push_nxt = 1'b1;
          if (result_refused) begin
            push_result = refusal(i_tx_stat.result);
            push_octets = result_octets;
          end else if (i_tx_stat.done) begin
            push_result = TXS_SENT;
          end else begin
            push_result      = TXS_ABORTED;
            push_octets      = result_now ? result_octets : octets_r;
            tx_cmd_nxt.abort = 1'b1;
          end
        end
        SEQ_IDLE, SEQ_TURN, SEQ_LISTEN, SEQ_RX_FRAME, SEQ_REARM: ;
        default: ;
      endcase
    end

    // A stop is kept only while its frame lasts
    if (state_nxt != SEQ_RX_FRAME) stop_nxt = 1'b0;
  end

  // ===========================================================================
  // Registers
  // ===========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r           <= SEQ_IDLE;
      reply_r           <= REPLY_NONE;
      reply_due_r       <= REPLY_NONE;
      start_sidx_r      <= '0;
      sfd_sidx_r        <= '0;
      frame_gen_r       <= '0;
      frame_ant_r       <= 1'b0;
      frame_ant_delay_r <= '0;
      frame_sts_r       <= 1'b0;
      drop_sfd_sidx_r   <= '0;
      drop_gen_r        <= '0;
      drop_ant_r        <= 1'b0;
      drop_ant_delay_r  <= '0;
      drop_sts_r        <= 1'b0;
      start_sts_r       <= 1'b0;
      start_seg_r       <= '0;
      start_ok_r        <= 1'b0;
      start_ready_r     <= 1'b0;
      octets_r          <= '0;
      listen_left_r     <= '0;
      turnaround_left_r <= '0;
      rx_continuous_r   <= 1'b0;
      stop_r            <= 1'b0;
      tx_cmd_r          <= '0;
      rx_abort_r        <= 1'b0;
      restart_r         <= 1'b0;
    end else begin
      state_r           <= state_nxt;
      reply_r           <= reply_nxt;
      reply_due_r       <= reply_r;
      start_sidx_r      <= start_sidx_nxt;
      sfd_sidx_r        <= sfd_sidx_nxt;
      octets_r          <= octets_nxt;
      listen_left_r     <= listen_left_nxt;
      turnaround_left_r <= turnaround_left_nxt;
      rx_continuous_r   <= rx_continuous_nxt;
      stop_r            <= stop_nxt;
      tx_cmd_r          <= tx_cmd_nxt;
      rx_abort_r        <= rx_abort_nxt;
      restart_r         <= restart_nxt;
      if (tx_accept) begin
        frame_gen_r       <= i_cfg.gen;
        frame_ant_r       <= i_cfg.ant_sel;
        frame_ant_delay_r <= i_cfg.ant_sel ? i_cfg.ant_delay1 : i_cfg.ant_delay0;
        frame_sts_r       <= i_cfg.sts_mode;
      end

      // A command accepted in the clock after a drop must not reach the drop's record
      if ((reply_nxt == REPLY_DROP_LATE) || (reply_nxt == REPLY_DROP_ABORT)) begin
        drop_sfd_sidx_r  <= sfd_sidx_r;
        drop_gen_r       <= frame_gen_r;
        drop_ant_r       <= frame_ant_r;
        drop_ant_delay_r <= frame_ant_delay_r;
        drop_sts_r       <= frame_sts_r;
      end

      // The transmit path takes the key and counter in the start clock
      if (tx_cmd_r.start) begin
        start_sts_r   <= i_cfg.sts_mode;
        start_seg_r   <= i_cfg.sts_seg;
        start_ok_r    <= i_sts_tx_ok;
        start_ready_r <= i_sts_ready;
      end
    end
  end

  // A commit applied while the receiver only listens restarts its search
  assign restart_nxt = i_apply && (state_r == SEQ_LISTEN) && (state_nxt == SEQ_LISTEN);

  // ===========================================================================
  // RF enables
  // ===========================================================================
  // Each enable is a flop of its own, loaded from the next state. The power
  // amplifier and the T/R switch act on the level, and a decode of state_r
  // could pass through a third state while its bits change.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rf_tx_en_r <= 1'b0;
      rf_rx_en_r <= 1'b0;
    end else begin
      rf_tx_en_r <= (state_nxt == SEQ_TX_SEND);
      rf_rx_en_r <= (state_nxt == SEQ_LISTEN) || (state_nxt == SEQ_RX_FRAME)
        || (state_nxt == SEQ_REARM);
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================
  assign o_tx_cmd = tx_cmd_r;
  assign o_rx_cmd.arm = rx_arm;
  assign o_rx_cmd.abort = rx_abort_r;
  assign o_rx_cmd.restart = restart_r;
  assign o_state = state_r;
  assign o_frame_busy     = (state_r == SEQ_TX_WAIT) || (state_r == SEQ_TX_SEND)
    || (state_r == SEQ_RX_FRAME);
  assign o_tx_accept = tx_accept;
  assign o_acquired = acquired;
  assign o_rx_frame_nxt = (state_nxt == SEQ_RX_FRAME);
  assign o_rf_tx_en = rf_tx_en_r;
  assign o_rf_rx_en = rf_rx_en_r;
  assign o_abort = i_cmd.abort_all;

  // TX status record
  logic              rec_drop;
  logic              rec_sts;
  logic [SIDX_W-1:0] rec_sfd_sidx;
  logic [      15:0] rec_ant_delay;

  assign rec_drop = (reply_due_r == REPLY_DROP_LATE) || (reply_due_r == REPLY_DROP_ABORT);
  assign rec_sts = rec_drop ? drop_sts_r : frame_sts_r;
  assign rec_sfd_sidx = rec_drop ? drop_sfd_sidx_r : sfd_sidx_r;
  assign rec_ant_delay = rec_drop ? drop_ant_delay_r : frame_ant_delay_r;

  always_comb begin
    o_txs_push         = push_nxt;
    o_txs_rec.result   = push_result;
    o_txs_rec.ant      = rec_drop ? drop_ant_r : frame_ant_r;
    o_txs_rec.gen      = rec_drop ? drop_gen_r : frame_gen_r;
    o_txs_rec.octets   = rec_sts ? '0 : push_octets;
    o_txs_rec.sfd_sidx = rec_sfd_sidx;
    o_txs_rec.ant_time = {rec_sfd_sidx, 6'd0} + TIME_W'(rec_ant_delay);
  end

  // STS start results: a start that may use its counter has used its blocks,
  // whatever ends the frame later
  assign o_tx_advance = result_now && start_sts_r && (i_tx_stat.result == TXR_OK);
  assign o_tx_seg     = start_seg_r;
  assign o_sts_key    = result_now && start_sts_r && !start_ok_r && !start_ready_r;
  assign o_sts_limit  = result_now && start_sts_r && !start_ok_r && start_ready_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  a_one_direction :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_rf_tx_en && o_rf_rx_en));
  a_no_arm_while_tx :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_tx_cmd.start || (state_r == SEQ_TX_WAIT)) |-> !o_rx_cmd.arm);
  a_start_result :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && (o_tx_cmd.start || o_tx_cmd.drop) |=> i_tx_stat.result_valid);
  // verilog_format: off
  a_single_tx_cmd :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $onehot0({o_tx_cmd.start, o_tx_cmd.drop, o_tx_cmd.abort}));
  // verilog_format: on
  a_state_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r <= SEQ_REARM);
  a_sts_no_drop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_tx_cmd.drop |-> !i_cfg.sts_mode);
  a_sts_refused :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    result_now && start_sts_r && !start_ok_r |-> i_tx_stat.result != TXR_OK);
  a_late_acquisition_aborted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && acquired_late |=> o_rx_cmd.abort);
  a_stopped_frame_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && (state_r == SEQ_RX_FRAME) && stop_r && !i_cmd.abort_all && !tx_request
      && (i_acq_evt.sfd_timeout || i_acq_evt.released || i_rx_evt.hdr_err)
    |=> state_r == SEQ_IDLE);

endmodule
