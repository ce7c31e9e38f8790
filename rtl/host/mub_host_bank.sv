// =============================================================================
// mub_host_bank.sv : pending and active banks with commit control
// =============================================================================

module mub_host_bank
  import mub_pkg::*;
  import mub_reg_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input mub_cfg_s              i_shadow,
    input mub_sts_bank_s         i_sts_shadow,
    input logic                  i_commit,
    input logic                  i_commit_at,
    input logic     [SIDX_W-1:0] i_commit_time,
    input logic     [SIDX_W-1:0] i_sidx,

    // Frame state from the sequencer and acquisition
    input logic i_frame_busy,
    input logic i_tx_accept,
    input logic i_acquired,

    // Counter advances, each by 16 N_seg blocks of its own frame
    input logic       i_tx_advance,
    input logic [1:0] i_tx_seg,
    input logic       i_rx_advance,
    input logic [1:0] i_rx_seg,

    output mub_cfg_s     o_cfg,
    output mub_sts_key_s o_sts_tx,
    output mub_sts_key_s o_sts_rx,
    output logic         o_sts_ready,
    output logic         o_pending,
    output logic         o_timed,
    output logic         o_apply,
    output logic         o_ant_sel_nxt
);

  // ===========================================================================
  // Pending bank
  // ===========================================================================
  mub_cfg_s              pending_r;
  mub_sts_bank_s         pending_sts_r;
  logic                  pending_valid_r;
  logic                  timed_r;
  logic                  due_r;
  logic     [SIDX_W-1:0] commit_sidx_r;
  logic     [SIDX_W-1:0] since_commit;
  logic                  request;
  logic                  apply;
  mub_cfg_s              active_r;

  assign request = i_commit || i_commit_at;
  assign since_commit = i_sidx - commit_sidx_r;

  // Never applied inside a frame, nor with an acquisition or a TX command
  assign apply = pending_valid_r && (!timed_r || due_r) && !i_frame_busy && !i_tx_accept
    && !i_acquired;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r       <= RST_BANK;
      pending_sts_r   <= '0;
      pending_valid_r <= 1'b0;
      timed_r         <= 1'b0;
      due_r           <= 1'b0;
      commit_sidx_r   <= '0;
    end else begin
      if (request) begin
        pending_r       <= i_shadow;
        pending_valid_r <= 1'b1;
        timed_r         <= i_commit_at;
        due_r           <= 1'b0;
        commit_sidx_r   <= i_commit_time;
      end else begin
        if (apply) pending_valid_r <= 1'b0;
        if (timed_r && !since_commit[SIDX_W-1]) due_r <= 1'b1;
      end

      // A request that replaces a pending one keeps its written flags, an
      // application in the same clock has already taken them
      if (request) begin
        pending_sts_r.key     <= i_sts_shadow.key;
        pending_sts_r.tx_v    <= i_sts_shadow.tx_v;
        pending_sts_r.rx_v    <= i_sts_shadow.rx_v;
        pending_sts_r.key_wr  <= i_sts_shadow.key_wr || (pending_sts_r.key_wr && !apply);
        pending_sts_r.tx_v_wr <= i_sts_shadow.tx_v_wr || (pending_sts_r.tx_v_wr && !apply);
        pending_sts_r.rx_v_wr <= i_sts_shadow.rx_v_wr || (pending_sts_r.rx_v_wr && !apply);
      end else if (apply) begin
        pending_sts_r.key_wr  <= 1'b0;
        pending_sts_r.tx_v_wr <= 1'b0;
        pending_sts_r.rx_v_wr <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Active bank
  // ===========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= RST_BANK;
    end else if (apply) begin
      active_r     <= pending_r;
      active_r.gen <= active_r.gen + 8'd1;
    end
  end

  // ===========================================================================
  // Active STS key and counters
  // ===========================================================================
  logic [AES_W-1:0] key_r;
  logic [AES_W-1:0] tx_v_r;
  logic [AES_W-1:0] rx_v_r;
  logic [AES_W-1:0] tx_v_advanced;
  logic [AES_W-1:0] rx_v_advanced;
  logic             key_loaded_r;
  logic             tx_v_loaded_r;
  logic             rx_v_loaded_r;
  logic             sts_ready;

  function automatic logic [AES_W-1:0] advanced(input logic [AES_W-1:0] v, input logic [1:0] seg);
    logic [STS_CTR_W-1:0] blocks;
    blocks = STS_CTR_W'(STS_SEG_BLOCKS) << seg;
    return {v[AES_W-1:STS_CTR_W], v[STS_CTR_W-1:0] + blocks};
  endfunction

  // V[31:0] + 16 N_seg stays at or below FFFFFFFF exactly when the bits of
  // V from 4 + log2(N_seg) up are not all set
  localparam int BLOCK_SHIFT = $clog2(STS_SEG_BLOCKS);

  function automatic logic has_room(input logic [STS_CTR_W-1:BLOCK_SHIFT] groups,
                                    input logic [1:0] seg);
    logic full;
    case (seg)
      2'd0:    full = &groups;
      2'd1:    full = &groups[STS_CTR_W-1:BLOCK_SHIFT+1];
      default: full = &groups[STS_CTR_W-1:BLOCK_SHIFT+2];
    endcase
    return !full;
  endfunction

  assign tx_v_advanced = i_tx_advance ? advanced(tx_v_r, i_tx_seg) : tx_v_r;
  assign rx_v_advanced = i_rx_advance ? advanced(rx_v_r, i_rx_seg) : rx_v_r;

  // An advance in the clock of an application acts on the old value
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      key_r         <= '0;
      tx_v_r        <= '0;
      rx_v_r        <= '0;
      key_loaded_r  <= 1'b0;
      tx_v_loaded_r <= 1'b0;
      rx_v_loaded_r <= 1'b0;
    end else begin
      tx_v_r <= (apply && pending_sts_r.tx_v_wr) ? pending_sts_r.tx_v : tx_v_advanced;
      rx_v_r <= (apply && pending_sts_r.rx_v_wr) ? pending_sts_r.rx_v : rx_v_advanced;
      if (apply && pending_sts_r.key_wr) key_r <= pending_sts_r.key;

      // A key load counts only the values loaded with it or after it
      if (apply) begin
        if (pending_sts_r.key_wr) begin
          key_loaded_r  <= 1'b1;
          tx_v_loaded_r <= pending_sts_r.tx_v_wr;
          rx_v_loaded_r <= pending_sts_r.rx_v_wr;
        end else begin
          tx_v_loaded_r <= tx_v_loaded_r || pending_sts_r.tx_v_wr;
          rx_v_loaded_r <= rx_v_loaded_r || pending_sts_r.rx_v_wr;
        end
      end
    end
  end

  assign sts_ready    = key_loaded_r && tx_v_loaded_r && rx_v_loaded_r;

  assign o_sts_tx.ok  = sts_ready && has_room(tx_v_r[STS_CTR_W-1:BLOCK_SHIFT], active_r.sts_seg);
  assign o_sts_tx.key = key_r;
  assign o_sts_tx.v   = tx_v_r;
  assign o_sts_rx.ok  = sts_ready && has_room(rx_v_r[STS_CTR_W-1:BLOCK_SHIFT], active_r.sts_seg);
  assign o_sts_rx.key = key_r;
  assign o_sts_rx.v   = rx_v_r;
  assign o_sts_ready  = sts_ready;

  assign o_cfg     = active_r;
  assign o_pending = pending_valid_r;
  assign o_timed   = timed_r;
  assign o_apply   = apply;

  // Port of the active bank from the next clock, for the antenna pin flop
  assign o_ant_sel_nxt = apply ? pending_r.ant_sel : active_r.ant_sel;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  // verilog_format: off
  a_gen_only_on_apply :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && !apply |=> $stable(active_r.gen));
  a_bank_only_on_apply :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && !apply |=> $stable(active_r));
  a_key_only_on_apply :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && !apply |=> $stable(key_r) && $stable(sts_ready));
  // verilog_format: on
  a_no_apply_in_frame :
  assert property (@(posedge i_clk) apply |-> !i_frame_busy && !i_acquired && !i_tx_accept);
  a_advance_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_tx_advance |-> i_tx_seg <= 2'(LIMIT_STS_SEG_MAX))
    and (i_rx_advance |-> i_rx_seg <= 2'(LIMIT_STS_SEG_MAX)));

endmodule
