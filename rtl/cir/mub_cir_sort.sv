// =============================================================================
// mub_cir_sort.sv : streaming top-16 tap sorter
// =============================================================================

module mub_cir_sort
  import mub_pkg::*;
  import mub_cir_pkg::*;
(
    input  logic         i_clk,
    input  logic         i_rst_n,
    input  logic         i_clear,
    input  logic         i_insert,
    input  mub_cir_tap_s i_tap,
    input  logic         i_pop,
    output mub_cir_tap_s o_head
);

  localparam int KEY_W = MAG_W + BIN_W;

  mub_cir_tap_s [FINGERS-1:0] entry_r;
  logic         [FINGERS-1:0] beaten;
  logic         [  KEY_W-1:0] new_key;

  // Stronger first, the earlier bin first on equal magnitude
  assign new_key = {i_tap.mag, ~i_tap.bin};

  always_comb begin
    for (int index = 0; index < FINGERS; index++) begin
      beaten[index] = !entry_r[index].valid ||
                      (new_key > {entry_r[index].mag, ~entry_r[index].bin});
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      entry_r <= '0;
    end else if (i_insert) begin
      if (beaten[0]) begin
        entry_r[0]       <= i_tap;
        entry_r[0].valid <= 1'b1;
      end
      for (int index = 1; index < FINGERS; index++) begin
        if (beaten[index] && beaten[index-1]) begin
          entry_r[index] <= entry_r[index-1];
        end else if (beaten[index]) begin
          entry_r[index]       <= i_tap;
          entry_r[index].valid <= 1'b1;
        end
      end
    end else if (i_pop) begin
      for (int index = 0; index < FINGERS - 1; index++) begin
        entry_r[index] <= entry_r[index+1];
      end
      entry_r[FINGERS-1] <= '0;
    end
  end

  assign o_head = entry_r[0];

  // ===========================================================================
  // Assertions
  // ===========================================================================
  // Beaten entries form one run at the tail, so the list stays sorted
  logic [FINGERS-1:0] beaten_tail;
  always_comb begin
    beaten_tail[FINGERS-1] = 1'b1;
    for (int index = 0; index < FINGERS - 1; index++) begin
      beaten_tail[index] = !beaten[index] || beaten[index+1];
    end
  end

  sorted_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_insert |-> &beaten_tail);

  one_op_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_insert && i_pop));

endmodule
