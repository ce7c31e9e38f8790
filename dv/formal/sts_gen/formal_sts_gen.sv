// =============================================================================
// formal_sts_gen.sv : STS chip buffer order, room and pace proof
// =============================================================================

module formal_sts_gen
  import mub_pkg::*;
(
    input logic                 i_clk,
    input logic                 start,
    input logic                 stop,
    input logic [        127:0] key,
    input logic [        127:0] v,
    input logic [          1:0] seg,
    input logic [          1:0] take
);

  localparam int LEAD_CLOCKS = 16;
  localparam int CHIP_W = 14;

  // ===========================================================================
  // Reset
  // ===========================================================================
  logic init_r = 1'b1;
  logic rst_n;

  always_ff @(posedge i_clk) init_r <= 1'b0;

  assign rst_n = !init_r;

  logic [1:0] valid;
  logic [1:0] chip;
  logic       underrun;
  logic       busy;

  mub_sts_key_s sts;

  assign sts = '{ok: 1'b1, key: key, v: v};

  mub_sts_gen dut (
      .i_clk     (i_clk),
      .i_rst_n   (rst_n),
      .i_start   (start),
      .i_stop    (stop),
      .i_sts     (sts),
      .i_seg     (seg),
      .o_valid   (valid),
      .o_chip    (chip),
      .i_take    (take),
      .o_underrun(underrun),
      .o_busy    (busy)
  );

  // ===========================================================================
  // Reference model
  // ===========================================================================
  // One chip of the frame is followed, at block tracked_block and bit
  // tracked_bit of that block. Its value is recorded when the block leaves the
  // core, and the chip taken at its index must carry it.
  // Both registers hold an arbitrary start value for the whole search
  logic [5:0] tracked_block;
  logic [6:0] tracked_bit;

  always_ff @(posedge i_clk) begin
    tracked_block <= tracked_block;
    tracked_bit   <= tracked_bit;
  end

  logic              flush;
  logic [       6:0] frame_blocks;
  logic [       6:0] blocks_r;
  logic [       6:0] accepted_r;
  logic [       6:0] delivered_r;
  logic [CHIP_W-1:0] consumed_r;
  logic [CHIP_W-1:0] left_r;
  logic [       4:0] lead_r;
  logic              started_r;
  logic [      95:0] v_high_r;
  logic [      31:0] v_low_r;
  logic [     127:0] key_r;
  logic              recorded_r;
  logic              recorded_bit_r;

  logic [       1:0] ready;
  logic [       1:0] taken;
  logic [CHIP_W-1:0] tracked;
  logic [CHIP_W-1:0] buffered;
  logic [CHIP_W-1:0] ahead;
  logic [       3:0] round;
  logic              landing;
  logic              to_come;
  logic              after_lead;

  assign flush = start || stop;

  always_comb begin
    case (seg)
      2'd0:    frame_blocks = 7'd16;
      2'd1:    frame_blocks = 7'd32;
      default: frame_blocks = 7'd64;
    endcase
  end

  assign ready      = valid[1] ? 2'd2 : (valid[0] ? 2'd1 : 2'd0);
  assign taken      = (take > ready) ? ready : take;
  assign tracked    = {1'b0, tracked_block, tracked_bit};
  assign buffered   = CHIP_W'(dut.cur_count_r) + (dut.next_full_r ? CHIP_W'(128) : '0);
  assign ahead      = tracked - consumed_r;
  assign round      = dut.u_aes.round_r;
  assign landing    = dut.u_aes.done_r;
  assign to_come    = (dut.blocks_r != '0) || (dut.pending_r != '0);
  assign after_lead = (lead_r >= 5'(LEAD_CLOCKS));

  always_ff @(posedge i_clk) begin
    if (!rst_n || (stop && !start)) begin
      blocks_r    <= '0;
      accepted_r  <= '0;
      delivered_r <= '0;
      consumed_r  <= '0;
      left_r      <= '0;
      lead_r      <= '0;
      started_r   <= 1'b0;
      recorded_r  <= 1'b0;
    end else if (start) begin
      blocks_r    <= frame_blocks;
      accepted_r  <= '0;
      delivered_r <= '0;
      consumed_r  <= '0;
      left_r      <= {frame_blocks, 7'd0};
      lead_r      <= 5'd1;
      started_r   <= 1'b1;
      recorded_r  <= 1'b0;
      v_high_r    <= v[127:32];
      v_low_r     <= v[31:0];
      key_r       <= key;
    end else begin
      accepted_r  <= accepted_r + 7'(dut.aes_start);
      delivered_r <= delivered_r + 7'(dut.aes_done);
      consumed_r  <= consumed_r + CHIP_W'(taken);
      left_r      <= left_r - CHIP_W'(taken);
      if (lead_r != '0 && !after_lead) lead_r <= lead_r + 5'd1;
      if (dut.aes_done && (delivered_r == {1'b0, tracked_block})) begin
        recorded_r     <= 1'b1;
        recorded_bit_r <= dut.aes_block[7'd127-tracked_bit];
      end
    end
  end

  // ===========================================================================
  // Assumptions from the chip users
  // ===========================================================================
  always_comb begin
    if (!rst_n) assume (!start && !stop && take == 2'd0);
    if (start) assume (seg != 2'd3);
    assume (take <= 2'd2);
    if (!flush) assume (CHIP_W'(take) <= left_r);
  end

  // ===========================================================================
  // Properties
  // ===========================================================================
  always_comb begin
    if (rst_n) begin
      // Order: the chip taken at the tracked index is the tracked bit
      if (!flush && taken != 2'd0 && consumed_r == tracked) begin
        assert (recorded_r && chip[0] == recorded_bit_r);
      end
      if (!flush && taken == 2'd2 && consumed_r + 1'b1 == tracked) begin
        assert (recorded_r && chip[1] == recorded_bit_r);
      end

      // Counter blocks requested in order, under the frame's key
      if (dut.aes_start) begin
        assert (started_r);
        assert (dut.u_aes.i_block == {v_high_r, v_low_r + 32'(accepted_r)});
        assert (dut.u_aes.i_key == key_r);
      end

      // Room: a finished block always lands in a free buffer
      if (dut.aes_done) assert (!dut.next_full_r);
      assert (dut.held <= 2'd2);
      assert (dut.cur_count_r <= 8'd128);
      if (dut.cur_count_r == '0) assert (!dut.next_full_r);

      // No chip beyond the frame, and busy exactly while chips remain
      assert (CHIP_W'(ready) <= left_r);
      assert (busy == (left_r != '0));

      // Pace: from the end of the lead, two chips or the frame's last one are
      // offered in every clock
      if (after_lead) begin
        assert (ready == ((left_r >= CHIP_W'(2)) ? 2'd2 : 2'(left_r)));
      end

      // Model and buffer agree
      assert (dut.blocks_r == blocks_r - accepted_r);
      assert (accepted_r - delivered_r == 7'(dut.pending_r));
      assert (dut.pending_r == 2'(round != '0) + 2'(landing));
      assert (accepted_r <= blocks_r);
      assert (blocks_r == '0 || blocks_r == 7'd16 || blocks_r == 7'd32 || blocks_r == 7'd64);
      assert (lead_r <= 5'(LEAD_CLOCKS));
      assert (delivered_r <= accepted_r);
      assert (consumed_r <= {delivered_r, 7'd0});
      assert (buffered == {delivered_r, 7'd0} - consumed_r);
      assert (left_r == {blocks_r, 7'd0} - consumed_r);
      assert (round <= 4'd10);
      if (started_r) begin
        assert (dut.count_r == v_low_r + 32'(accepted_r));
        assert (dut.v_high_r == v_high_r);
        assert (dut.key_r == key_r);
      end else begin
        assert (blocks_r == '0 && lead_r == '0 && delivered_r == '0 && consumed_r == '0);
      end

      // The tracked bit sits at its place in the buffer until taken
      assert (recorded_r == (delivered_r > {1'b0, tracked_block}));
      if (recorded_r && tracked >= consumed_r) begin
        if (ahead < CHIP_W'(dut.cur_count_r)) begin
          assert (dut.cur_r[7'd127-ahead[6:0]] == recorded_bit_r);
        end else begin
          assert (dut.next_full_r && ahead - CHIP_W'(dut.cur_count_r) < CHIP_W'(128));
          assert (dut.next_r[7'd127-7'(ahead-CHIP_W'(dut.cur_count_r))] == recorded_bit_r);
        end
      end

      // Lead and refill margins. After the lead, chips still to come land
      // before the buffer runs dry at two chips a clock.
      if (lead_r != '0 && !after_lead) assert (started_r);
      if (after_lead && to_come) begin
        if (landing) assert (buffered >= CHIP_W'(2));
        if (round != '0) begin
          assert (buffered + (landing ? CHIP_W'(128) : '0) >= CHIP_W'(24) - CHIP_W'({round, 1'b0}));
        end
        if (round == '0 && !landing && dut.held < 2'd2) assert (buffered >= CHIP_W'(24));
      end
    end
  end

endmodule
