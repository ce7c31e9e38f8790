// =============================================================================
// mub_rx_buf_sva.sv : RX buffer proof properties as concurrent SVA
// =============================================================================

module mub_rx_buf_sva
  import mub_rx_pkg::*;
(
    input logic                 i_clk,
    input logic                 i_rst_n,
    input logic [BUF_PTR_W-1:0] used,
    input logic [          3:0] resv_words_r,
    input logic [          1:0] out_cnt_r,
    input logic                 pend_r,
    input logic                 out_wr_r,
    input logic                 out_rd_r,
    input logic                 accept,
    input logic                 desc_push
);

  // The closer needs 23 clocks from an accepted close to the queued packet
  localparam int CLOSE_CLOCKS = 23;

  f_reserve_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    11'(used) + 11'(resv_words_r) <= 11'(BUF_DEPTH));

  f_out_stage :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (3'(out_cnt_r) + 3'(pend_r) <= 3'd2) && (out_wr_r == (out_rd_r ^ out_cnt_r[0])));

  f_close_queued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) accept |-> ##[1:CLOSE_CLOCKS] desc_push);

endmodule
