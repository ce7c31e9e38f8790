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
    input logic                  i_commit,
    input logic                  i_commit_at,
    input logic     [SIDX_W-1:0] i_commit_time,
    input logic     [SIDX_W-1:0] i_sidx,

    // Frame state from the sequencer and acquisition
    input logic i_frame_busy,
    input logic i_tx_accept,
    input logic i_acquired,

    output mub_cfg_s o_cfg,
    output logic     o_pending,
    output logic     o_timed,
    output logic     o_apply
);

  // ===========================================================================
  // Pending bank
  // ===========================================================================
  mub_cfg_s              pending_r;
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

  assign o_cfg     = active_r;
  assign o_pending = pending_valid_r;
  assign o_timed   = timed_r;
  assign o_apply   = apply;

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
  // verilog_format: on
  a_no_apply_in_frame :
  assert property (@(posedge i_clk) apply |-> !i_frame_busy && !i_acquired && !i_tx_accept);

endmodule
