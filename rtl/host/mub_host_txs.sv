// =============================================================================
// mub_host_txs.sv : transmit status record FIFO
// =============================================================================

module mub_host_txs
  import mub_reg_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic         i_push,
    input mub_txs_rec_s i_rec,
    input logic         i_pop,

    output mub_txs_rec_s       o_head,
    output logic         [3:0] o_count,
    output logic               o_overflow
);

  localparam int PTR_W = $clog2(TXS_DEPTH);
  localparam logic [3:0] DEPTH_COUNT = 4'(TXS_DEPTH);

  mub_txs_rec_s [TXS_DEPTH-1:0] mem_r;
  logic         [    PTR_W-1:0] wr_ptr_r;
  logic         [    PTR_W-1:0] rd_ptr_r;
  logic         [          3:0] count_r;
  logic                         empty;
  logic                         full;
  logic                         do_pop;
  logic                         do_push;

  assign empty   = (count_r == 4'd0);
  assign full    = (count_r == DEPTH_COUNT);
  assign do_pop  = i_pop && !empty;

  // A full FIFO still takes a record in the clock of a pop
  assign do_push = i_push && (!full || do_pop);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      count_r  <= '0;
    end else begin
      if (do_push) wr_ptr_r <= wr_ptr_r + 1'b1;
      if (do_pop) rd_ptr_r <= rd_ptr_r + 1'b1;
      count_r <= count_r + 4'(do_push) - 4'(do_pop);
    end
  end

  // Record storage needs no reset, the count guards it
  always_ff @(posedge i_clk) begin
    if (do_push) mem_r[wr_ptr_r] <= i_rec;
  end

  assign o_head     = empty ? '0 : mem_r[rd_ptr_r];
  assign o_count    = count_r;
  assign o_overflow = i_push && !do_push;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= DEPTH_COUNT);
  a_pointers_match :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((wr_ptr_r - rd_ptr_r) == PTR_W'(count_r)));

endmodule
