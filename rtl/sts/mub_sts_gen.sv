// =============================================================================
// mub_sts_gen.sv : STS chip sequence generator
// =============================================================================

module mub_sts_gen
  import mub_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Frame start and stop, the key and V read at the start
    input logic         i_start,
    input logic         i_stop,
    input mub_sts_key_s i_sts,
    input logic [1:0]   i_seg,

    // Chips, the next one in bit 0, a set bit for a -1 chip
    output logic [1:0] o_valid,
    output logic [1:0] o_chip,
    input  logic [1:0] i_take,
    output logic       o_underrun,
    output logic       o_busy
);

  // ===========================================================================
  // Sizes
  // ===========================================================================
  localparam int LEAD_CLOCKS = 16;

  localparam logic [7:0] FULL = 8'(STS_BLOCK_CHIPS);

  // ===========================================================================
  // Session and counter
  // ===========================================================================
  logic                       flush;
  logic           [AES_W-1:0] key_r;
  logic [AES_W-STS_CTR_W-1:0] v_high_r;
  logic       [STS_CTR_W-1:0] count_r;
  logic       [STS_CTR_W-1:0] count_nxt;
  logic                 [6:0] blocks_r;
  logic                 [6:0] blocks_nxt;
  logic                 [6:0] frame_blocks;

  assign flush = i_start || i_stop;

  always_comb begin
    case (i_seg)
      2'd0:    frame_blocks = 7'(STS_SEG_BLOCKS);
      2'd1:    frame_blocks = 7'(2 * STS_SEG_BLOCKS);
      default: frame_blocks = 7'(STS_SEG_MAX * STS_SEG_BLOCKS);
    endcase
  end

  // The transmit start and the receive check act on ok, so it is unused here
  // verilator lint_off UNUSEDSIGNAL
  logic sts_ok_unused;
  assign sts_ok_unused = i_sts.ok;
  // verilator lint_on UNUSEDSIGNAL

  // ===========================================================================
  // Block requests
  // ===========================================================================
  // A block is started only when it has a buffer to land in, so a result
  // never waits and the core needs no stall.
  logic             aes_start;
  logic             aes_ready;
  logic             aes_done;
  logic [AES_W-1:0] aes_block;
  logic       [1:0] pending_r;
  logic       [1:0] pending_nxt;
  logic       [1:0] held;
  logic       [7:0] cur_count_r;
  logic             next_full_r;

  assign held      = 2'(cur_count_r != '0) + 2'(next_full_r) + pending_r;
  assign aes_start = !flush && (blocks_r != '0) && aes_ready && (held < 2'd2);

  mub_sts_aes u_aes (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(flush),
      .i_start(aes_start),
      .o_ready(aes_ready),
      .i_key  (key_r),
      .i_block({v_high_r, count_r}),
      .o_done (aes_done),
      .o_block(aes_block)
  );

  always_comb begin
    count_nxt   = count_r;
    blocks_nxt  = blocks_r;
    pending_nxt = pending_r;
    if (i_start) begin
      count_nxt   = i_sts.v[STS_CTR_W-1:0];
      blocks_nxt  = frame_blocks;
      pending_nxt = '0;
    end else if (i_stop) begin
      blocks_nxt  = '0;
      pending_nxt = '0;
    end else begin
      if (aes_start) begin
        count_nxt  = count_r + 1'b1;
        blocks_nxt = blocks_r - 7'd1;
      end
      pending_nxt = pending_r + 2'(aes_start) - 2'(aes_done);
    end
  end

  // ===========================================================================
  // Chip buffer
  // ===========================================================================
  // The current block shifts out from bit 127. It is refilled in the clock it
  // runs dry, so an empty current block means the next one is empty too.
  logic [AES_W-1:0] cur_r;
  logic [AES_W-1:0] cur_nxt;
  logic       [7:0] cur_count_nxt;
  logic [AES_W-1:0] next_r;
  logic [AES_W-1:0] next_nxt;
  logic             next_full_nxt;
  logic       [1:0] ready;
  logic       [1:0] taken;
  logic             short;
  logic             underrun_r;
  logic             underrun_nxt;

  always_comb begin
    if (cur_count_r == '0) begin
      ready = 2'd0;
    end else if (cur_count_r == 8'd1) begin
      ready = next_full_r ? 2'd2 : 2'd1;
    end else begin
      ready = 2'd2;
    end
  end

  assign short = (i_take > ready);
  assign taken = short ? ready : i_take;

  always_comb begin
    cur_nxt       = cur_r;
    cur_count_nxt = cur_count_r;
    next_nxt      = next_r;
    next_full_nxt = next_full_r;
    underrun_nxt  = underrun_r || short;

    if (flush) begin
      cur_count_nxt = '0;
      next_full_nxt = 1'b0;
      underrun_nxt  = 1'b0;
    end else if ({6'd0, taken} < cur_count_r) begin
      // Chips left in the current block
      cur_nxt       = cur_r << taken;
      cur_count_nxt = cur_count_r - {6'd0, taken};
      if (aes_done) begin
        next_nxt      = aes_block;
        next_full_nxt = 1'b1;
      end
    end else if (next_full_r) begin
      // Current block used up, the next one moves in
      cur_nxt       = next_r << (taken - cur_count_r[1:0]);
      cur_count_nxt = FULL - {6'd0, taken - cur_count_r[1:0]};
      next_nxt      = aes_block;
      next_full_nxt = aes_done;
    end else begin
      // Both empty, a finished block goes straight to the current one
      cur_nxt       = aes_block;
      cur_count_nxt = aes_done ? FULL : 8'd0;
    end
  end

  // ===========================================================================
  // Registers
  // ===========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      blocks_r    <= '0;
      pending_r   <= '0;
      cur_count_r <= '0;
      next_full_r <= 1'b0;
      underrun_r  <= 1'b0;
    end else begin
      blocks_r    <= blocks_nxt;
      pending_r   <= pending_nxt;
      cur_count_r <= cur_count_nxt;
      next_full_r <= next_full_nxt;
      underrun_r  <= underrun_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      key_r    <= i_sts.key;
      v_high_r <= i_sts.v[AES_W-1:STS_CTR_W];
    end
    count_r <= count_nxt;
    cur_r   <= cur_nxt;
    next_r  <= next_nxt;
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================
  assign o_valid    = {ready[1], ready != 2'd0};
  assign o_chip     = {(cur_count_r == 8'd1) ? next_r[AES_W-1] : cur_r[AES_W-2], cur_r[AES_W-1]};
  assign o_underrun = underrun_r;
  assign o_busy     = (blocks_r != '0) || (pending_r != '0) || (cur_count_r != '0) || next_full_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  // Clocks since the start and chips of the frame not yet taken
  int lead_r;
  int left_r;

  // A start wins over a stop in the same clock, as in the counter above
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lead_r <= 0;
      left_r <= 0;
    end else if (i_start) begin
      lead_r <= 1;
      left_r <= STS_BLOCK_CHIPS * int'(frame_blocks);
    end else if (i_stop) begin
      lead_r <= 0;
      left_r <= 0;
    end else begin
      if (lead_r != 0 && lead_r < LEAD_CLOCKS) lead_r <= lead_r + 1;
      left_r <= left_r - int'(taken);
    end
  end

  a_seg_code :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> i_seg != 2'd3);

  a_take_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_take <= 2'd2);

  a_take_inside_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !flush |-> int'(i_take) <= left_r);

  a_no_underrun_after_lead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !flush && (lead_r >= LEAD_CLOCKS) && (int'(i_take) <= left_r) |-> !short);

  a_held_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) held <= 2'd2);

  a_done_has_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) aes_done |-> !next_full_r);

  a_empty_cur_empty_next :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (cur_count_r == '0) |-> !next_full_r);

  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cur_count_r <= FULL);
`endif

endmodule
