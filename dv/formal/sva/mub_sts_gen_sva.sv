// =============================================================================
// mub_sts_gen_sva.sv : STS chip buffer proof properties as concurrent SVA
// =============================================================================

module mub_sts_gen_sva #(
    parameter int LEAD_CLOCKS = 16
) (
    input logic         i_clk,
    input logic         i_rst_n,
    input logic         i_start,
    input logic         i_stop,
    input logic [  1:0] i_seg,
    input logic [127:0] v,
    input logic [  1:0] o_valid,
    input logic [  1:0] o_chip,
    input logic [  1:0] i_take,
    input logic         o_busy,
    input logic         aes_start,
    input logic         aes_done,
    input logic [127:0] aes_block,
    input logic [127:0] aes_in
);

  // ===========================================================================
  // Chips delivered by the core and not yet taken
  // ===========================================================================
  bit          queue[$];
  int          left_r;
  int          lead_r;
  logic [31:0] count_r;
  logic [95:0] v_high_r;

  logic        flush;
  int          ready;
  int          taken;
  int          frame_chips;
  logic        expected_first;
  logic        expected_second;

  assign flush = i_start || i_stop;
  assign ready = o_valid[1] ? 2 : int'(o_valid[0]);
  assign taken = (int'(i_take) > ready) ? ready : int'(i_take);

  always_comb begin
    case (i_seg)
      2'd0:    frame_chips = 2048;
      2'd1:    frame_chips = 4096;
      default: frame_chips = 8192;
    endcase
    expected_first  = (queue.size() > 0) ? queue[0] : 1'b0;
    expected_second = (queue.size() > 1) ? queue[1] : 1'b0;
  end

  // A start in the clock of a stop wins, as in the generator
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || (i_stop && !i_start)) begin
      queue.delete();
      left_r <= 0;
      lead_r <= 0;
    end else if (i_start) begin
      queue.delete();
      left_r   <= frame_chips;
      lead_r   <= 1;
      count_r  <= v[31:0];
      v_high_r <= v[127:32];
    end else begin
      for (int k = 0; k < taken; k++) void'(queue.pop_front());
      if (aes_done) begin
        for (int k = 127; k >= 0; k--) queue.push_back(aes_block[k]);
      end
      left_r <= left_r - taken;
      if (lead_r != 0 && lead_r < LEAD_CLOCKS) lead_r <= lead_r + 1;
      if (aes_start) count_r <= count_r + 32'd1;
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================
  f_chip_order_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !flush && (taken >= 1) |-> (queue.size() >= 1) && (o_chip[0] == expected_first));

  f_chip_order_second :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !flush && (taken == 2) |-> (queue.size() >= 2) && (o_chip[1] == expected_second));

  f_counter_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    aes_start |-> aes_in == {v_high_r, count_r});

  f_no_chip_past_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ready <= left_r);

  f_busy_while_left :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_busy == (left_r != 0));

  f_pace_after_lead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (lead_r >= LEAD_CLOCKS) |-> ready == ((left_r >= 2) ? 2 : left_r));

endmodule
