// =============================================================================
// mub_tx_fifo_sva.sv : packet FIFO proof properties as concurrent SVA
// =============================================================================

module mub_tx_fifo_sva
  import mub_pkg::*;
#(
    parameter int PTR_W = 10
) (
    input logic              i_clk,
    input logic              i_rst_n,
    input logic              o_tready,
    input logic              ready_r,
    input logic              full,
    input logic              len_full,
    input logic              at_cut,
    input logic              discard_r,
    input logic              over,
    input logic              wr_en,
    input logic              len_push,
    input logic [PTR_W+11:0] len_new,
    input logic [      10:0] wr_count_r,
    input logic              i_frame_begin,
    input logic              i_frame_end,
    input logic              o_octet_valid
);

  localparam logic [10:0] LIMIT = 11'(PACKET_MAX);

  logic own_open_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) own_open_r <= 1'b0;
    else if (i_frame_begin) own_open_r <= 1'b1;
    else if (i_frame_end) own_open_r <= 1'b0;
  end

  f_count_words :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (wr_count_r[1:0] == 2'b00) && (wr_count_r <= LIMIT));

  f_discard_at_cut :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) discard_r |-> at_cut);

  f_nothing_past_cut :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) over |-> !wr_en);

  f_cut_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    len_push && over |-> (len_new[PTR_W+11] && len_new[PTR_W+:11] == LIMIT));

  f_ready_at_cut :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ready_r && !len_full && (at_cut || discard_r) |-> o_tready);

  f_ready_with_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ready_r && !len_full && !full |-> o_tready);

  f_octets_in_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !own_open_r |-> !o_octet_valid);

endmodule
