// =============================================================================
// mub_host_bank_sva.sv : bank commit proof properties as concurrent SVA
// =============================================================================

module mub_host_bank_sva
  import mub_pkg::*;
(
    input logic     i_clk,
    input logic     i_rst_n,
    input logic     apply,
    input logic     request,
    input logic     pending_valid_r,
    input logic     timed_r,
    input logic     due_r,
    input logic     i_frame_busy,
    input logic     i_tx_accept,
    input logic     i_acquired,
    input mub_cfg_s i_shadow,
    input mub_cfg_s pending_r,
    input mub_cfg_s active_r
);

  function automatic mub_cfg_s body(input mub_cfg_s cfg);
    body     = cfg;
    body.gen = '0;
  endfunction

  f_apply_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) apply |-> pending_valid_r);

  f_apply_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) apply |=> (active_r.gen == $past(
      active_r.gen
  ) + 8'd1) && (body(
      active_r
  ) == body(
      $past(pending_r)
  )));

  f_apply_timed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) apply && timed_r |-> due_r);

  f_apply_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    pending_valid_r && (!timed_r || due_r) && !i_frame_busy && !i_tx_accept && !i_acquired |-> apply);

  f_replace :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    request |=> pending_valid_r && (pending_r == $past(
      i_shadow
  )));

endmodule
