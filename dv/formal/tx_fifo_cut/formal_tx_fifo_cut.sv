// =============================================================================
// formal_tx_fifo_cut.sv : packet FIFO cut and space proof at full size
// =============================================================================

module formal_tx_fifo_cut
  import mub_pkg::*;
(
    input logic        i_clk,
    input logic        tvalid,
    input logic [ 3:0] tkeep,
    input logic        tlast,
    input logic [31:0] tdata,
    input logic        pop,
    input logic        frame_begin,
    input logic        frame_end,
    input logic        octet_take
);

  localparam int DEPTH = 512;
  localparam int LEN_DEPTH = 512;
  localparam logic [10:0] LIMIT = 11'(PACKET_MAX);

  // ===========================================================================
  // Reset
  // ===========================================================================
  logic init_r = 1'b1;
  logic up_r = 1'b0;
  logic rst_n;
  logic own_open_r;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
    up_r   <= !init_r;
  end

  assign rst_n = !init_r;

  logic        tready;
  logic        head_valid;
  logic [10:0] head_octets;
  logic        head_oversize;
  logic        octet_valid;
  logic [ 7:0] octet;

  mub_tx_fifo #(
      .DEPTH    (DEPTH),
      .LEN_DEPTH(LEN_DEPTH)
  ) dut (
      .i_clk          (i_clk),
      .i_rst_n        (rst_n),
      .i_tvalid       (tvalid),
      .o_tready       (tready),
      .i_tdata        (tdata),
      .i_tkeep        (tkeep),
      .i_tlast        (tlast),
      .o_head_valid   (head_valid),
      .o_head_octets  (head_octets),
      .o_head_oversize(head_oversize),
      .i_pop          (pop),
      .i_frame_begin  (frame_begin),
      .i_frame_end    (frame_end),
      .o_octet_valid  (octet_valid),
      .o_octet        (octet),
      .i_octet_take   (octet_take)
  );

  always_ff @(posedge i_clk) begin
    if (!rst_n) own_open_r <= 1'b0;
    else if (frame_begin) own_open_r <= 1'b1;
    else if (frame_end) own_open_r <= 1'b0;
  end

  // ===========================================================================
  // Assumptions from the transmit path
  // ===========================================================================
  always_comb begin
    if (tvalid) begin
      if (tlast) begin
        assume (tkeep == 4'b0000 || tkeep == 4'b0001 || tkeep == 4'b0011 || tkeep == 4'b0111
                || tkeep == 4'b1111);
      end else begin
        assume (tkeep == 4'b1111);
      end
    end
    if (!rst_n) assume (!pop && !frame_begin && !frame_end && !octet_take);
    if (pop) assume (head_valid);
    if (frame_begin) assume (pop && !head_oversize && (!own_open_r || frame_end));
    if (frame_end) assume (own_open_r);
    if (octet_take) assume (octet_valid && own_open_r && !frame_end);
  end

  // ===========================================================================
  // Properties
  // ===========================================================================
  always_comb begin
    if (rst_n) begin
      // Octet count in whole words, up to the cut
      assert (dut.wr_count_r[1:0] == 2'b00);
      assert (dut.wr_count_r <= LIMIT);
      if (dut.discard_r) assert (dut.at_cut);

      // Nothing stored past the cut, and the entry says so
      if (dut.over) assert (!dut.wr_en);
      if (dut.len_push) begin
        assert (dut.len_new.octets <= LIMIT);
        if (dut.over) assert (dut.len_new.oversize && dut.len_new.octets == LIMIT);
      end

      // TREADY stays high at the cut, and low only when full
      if (up_r && !dut.len_full) begin
        if (dut.at_cut || dut.discard_r) assert (tready);
        if (!dut.full) assert (tready);
      end

      // No overflow of either queue
      if (dut.wr_en) assert (!dut.full);
      if (dut.len_push) assert (!dut.len_full);
      assert (dut.len_count_r <= 10'(LEN_DEPTH));
      assert (dut.len_ram_count_r <= 10'(LEN_DEPTH));
      assert (11'(dut.len_count_r) == 11'(dut.len_ram_count_r) + 11'(dut.len_in_flight_r)
              + 11'(dut.look_count_r));
      assert (dut.look_count_r + 2'(dut.len_in_flight_r) <= 2'd2);
      if (dut.len_count_r != '0) assert (head_valid);
    end
  end

endmodule
