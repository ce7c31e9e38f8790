// =============================================================================
// mub_rx_sva.sv : receive abort proof properties as concurrent SVA
// =============================================================================

module mub_rx_sva
  import mub_pkg::*;
(
    input logic              i_clk,
    input logic              i_rst_n,
    input mub_rx_cmd_s       i_rx_cmd,
    input logic        [1:0] dec_r,
    input logic              close_pend_r,
    input logic              close_ready
);

  // One close ahead of the aborted one, then its own, at 23 clocks each
  localparam int ABORT_CLOCKS = 48;

  f_abort_decoder_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rx_cmd.abort |=> dec_r == 2'd0);

  f_abort_closed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rx_cmd.abort |-> ##[1:ABORT_CLOCKS] (close_ready && !close_pend_r));

endmodule
