// =============================================================================
// mub_rake_finger.sv : one RAKE finger despreading MCIDS blocks
// =============================================================================

module mub_rake_finger
  import mub_pkg::*;
  import mub_rake_pkg::*;
(
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_run,
    input  logic                        i_load,
    input  logic                        i_enable,
    input  logic signed [ OFFSET_W-1:0] i_offset,
    input  logic signed [          1:0] i_slip,
    input  logic        [SLIP_ID_W-1:0] i_slip_block,
    input  delta_t      [SLIP_BLOCKS-1:0] i_delta,
    input  cplx8_t      [    LANES-1:0] i_samples,
    input  logic                        i_ack,
    output logic                        o_req,
    output logic        [          1:0] o_slot,
    output desp_block_t                 o_hold,
    output delta_t                      o_delta
);

  // ---------------------------------------------------------------------------
  // Chip timing
  // ---------------------------------------------------------------------------
  // offset_r is the position of the next chip sample relative to lane 0 of
  // the current delayed word. It counts down by a clock's three samples until
  // the finger's first chip, and stays within 0 to 2 from then on.
  logic                        enabled_r;
  logic signed [ OFFSET_W-1:0] offset_r;
  logic        [  CHIP_IW-1:0] chip_r;
  logic        [SLIP_ID_W-1:0] block_r;

  logic                        waiting;
  logic                        active;
  logic signed [          3:0] second_pos;
  logic signed [          3:0] third_pos;
  logic                        second;
  logic        [  CHIP_IW-1:0] chip_b;
  logic        [    CHIP_IW:0] chip_next;

  // ---------------------------------------------------------------------------
  // Pending slips
  // ---------------------------------------------------------------------------
  // Slips are queued in order until this finger reaches the start of the
  // block each is meant for, also while the finger still waits for its first
  // chip, and each then lengthens or shortens the gap before chip 0 of that
  // block. A finger 767 samples behind the tracked path can hold three (RAKE
  // description, section 6). Empty entries hold zero.
  localparam int HELD_W = $clog2(SLIP_QUEUE + 1);

  logic        [SLIP_QUEUE-1:0][          1:0] queue_slip_r;
  logic        [SLIP_QUEUE-1:0][SLIP_ID_W-1:0] queue_block_r;
  logic        [    HELD_W-1:0]                held_r;
  logic signed [          1:0]                 pending;
  logic                                        push;
  logic        [    HELD_W-1:0]                tail;
  logic                                        due;
  logic signed [          1:0]                 slip_a;
  logic signed [          1:0]                 slip_b;
  logic                                        applied;

  assign pending    = queue_slip_r[0];
  assign push       = (i_slip != '0) && enabled_r;
  assign tail       = held_r - HELD_W'(applied);
  assign due        = (pending != '0) && (queue_block_r[0] == block_r + 1'b1);
  assign slip_a     = (due && chip_r == '1) ? pending : 2'sd0;
  assign slip_b     = (due && chip_b == '1) ? pending : 2'sd0;
  assign applied    = active && due && ((chip_r == '1) || (second && chip_b == '1));

  assign waiting    = enabled_r && (offset_r > OFFSET_W'(signed'(2)));
  assign active     = enabled_r && !waiting;
  assign second_pos = 4'(offset_r[1:0]) + 4'sd2 + 4'(slip_a);
  assign second     = active && (second_pos <= 4'sd2);
  assign third_pos  = second_pos - 4'sd1 + 4'(slip_b);
  assign chip_b     = chip_r + 1'b1;
  assign chip_next  = (CHIP_IW + 1)'(chip_r) + (second ? (CHIP_IW + 1)'(2) : (CHIP_IW + 1)'(1));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_run) begin
      enabled_r <= 1'b0;
      offset_r  <= '0;
      chip_r    <= '0;
      block_r   <= '0;
    end else if (i_load) begin
      enabled_r <= i_enable;
      offset_r  <= i_offset;
      chip_r    <= '0;
      block_r   <= '0;
    end else if (waiting) begin
      offset_r <= offset_r - OFFSET_W'(3);
    end else if (active) begin
      if (second) begin
        offset_r <= OFFSET_W'(third_pos);
      end else begin
        offset_r <= OFFSET_W'(second_pos - 4'sd3);
      end
      chip_r <= chip_next[CHIP_IW-1:0];
      if (chip_next[CHIP_IW]) block_r <= block_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_run || i_load) begin
      queue_slip_r  <= '0;
      queue_block_r <= '0;
      held_r        <= '0;
    end else begin
      if (applied) begin
        for (int q = 0; q < SLIP_QUEUE - 1; q++) begin
          queue_slip_r[q]  <= queue_slip_r[q+1];
          queue_block_r[q] <= queue_block_r[q+1];
        end
        queue_slip_r[SLIP_QUEUE-1]  <= '0;
        queue_block_r[SLIP_QUEUE-1] <= '0;
      end
      if (push) begin
        queue_slip_r[tail]  <= i_slip;
        queue_block_r[tail] <= i_slip_block;
      end
      held_r <= tail + HELD_W'(push);
    end
  end

  // ---------------------------------------------------------------------------
  // Chip selection
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic              valid;
    logic [SYM_IW-1:0] sym;
    logic              first;
    logic              last;
    logic              neg;
    cplx8_t            x;
  } chip_t;

  function automatic chip_t pick(input logic valid, input logic [CHIP_IW-1:0] chip,
                                 input cplx8_t x);
    chip_t                      result;
    logic  [CHIP_IW-SYM_IW-1:0] row;
    result.valid = valid;
    result.sym   = chip[SYM_IW-1:0];
    row          = chip[CHIP_IW-1:SYM_IW];
    result.first = (row == '0);
    result.last  = (row == '1);
    result.neg   = ^(row & chip[SYM_IW-1:0]);
    result.x     = x;
    return result;
  endfunction

  function automatic cplx8_t lane(input cplx8_t [LANES-1:0] samples, input logic [1:0] index);
    unique case (index)
      2'd1:    return samples[1];
      2'd2:    return samples[2];
      default: return samples[0];
    endcase
  endfunction

  chip_t chip_a_r;
  chip_t chip_b_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_run) begin
      chip_a_r <= '0;
      chip_b_r <= '0;
    end else begin
      chip_a_r <= pick(active, chip_r, lane(i_samples, offset_r[1:0]));
      chip_b_r <= pick(second, chip_b, lane(i_samples, second_pos[1:0]));
    end
  end

  // ---------------------------------------------------------------------------
  // Despreading
  // ---------------------------------------------------------------------------
  // Symbol m collects the 16 chips 16j+m of a block. Row 0 starts a new sum
  // and row 15 moves the finished sum to the hold register for combining.
  desp_block_t       acc_r;
  desp_block_t       hold_r;
  desp_t             sum_a;
  desp_t             sum_b;
  logic              block_done;
  logic        [1:0] slot_r;

  function automatic desp_t chip_sum(input cplx8_t x, input logic neg, input logic first,
                                     input desp_t acc);
    desp_t                    result;
    logic signed [DESP_W-1:0] x_re;
    logic signed [DESP_W-1:0] x_im;
    x_re = DESP_W'(x.re);
    x_im = DESP_W'(x.im);
    if (neg) begin
      x_re = -x_re;
      x_im = -x_im;
    end
    result.re = (first ? '0 : acc.re) + x_re;
    result.im = (first ? '0 : acc.im) + x_im;
    return result;
  endfunction

  assign sum_a = chip_sum(chip_a_r.x, chip_a_r.neg, chip_a_r.first, acc_r[chip_a_r.sym]);
  assign sum_b = chip_sum(chip_b_r.x, chip_b_r.neg, chip_b_r.first, acc_r[chip_b_r.sym]);
  assign block_done = (chip_a_r.valid && chip_a_r.last && chip_a_r.sym == '1) ||
                      (chip_b_r.valid && chip_b_r.last && chip_b_r.sym == '1);

  always_ff @(posedge i_clk) begin
    if (chip_a_r.valid) begin
      if (chip_a_r.last) hold_r[chip_a_r.sym] <= sum_a;
      else acc_r[chip_a_r.sym] <= sum_a;
    end
    if (chip_b_r.valid) begin
      if (chip_b_r.last) hold_r[chip_b_r.sym] <= sum_b;
      else acc_r[chip_b_r.sym] <= sum_b;
    end
  end

  // ---------------------------------------------------------------------------
  // Combining request
  // ---------------------------------------------------------------------------
  // The block counter has already moved on to the next block when the last
  // chip of a block is added, so the finished block's offset is one back.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_run) begin
      o_req   <= 1'b0;
      o_slot  <= '0;
      o_delta <= '0;
      slot_r  <= '0;
    end else begin
      if (block_done) begin
        o_req   <= 1'b1;
        o_slot  <= slot_r;
        o_delta <= i_delta[block_r-1'b1];
        slot_r  <= (slot_r == 2'd2) ? 2'd0 : slot_r + 1'b1;
      end else if (i_ack) begin
        o_req <= 1'b0;
      end
    end
  end

  assign o_hold = hold_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  a_queue_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_run)
    push |-> (held_r < HELD_W'(SLIP_QUEUE)) || applied);
  // A slip must come before this finger reaches its block, and no more than
  // three block starts ahead, which the two-bit block number can name
  a_slip_ahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_run)
    push |-> (i_slip_block != block_r));
  a_pending_ahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_run)
    (pending != '0) |-> (queue_block_r[0] != block_r));
`ifndef SYNTHESIS
  // Every slip that the tracked path takes is applied here or still held
  logic [7:0] slips_sent_r;
  logic [7:0] slips_taken_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_run || i_load) begin
      slips_sent_r  <= '0;
      slips_taken_r <= '0;
    end else begin
      if (push) slips_sent_r <= slips_sent_r + 1'b1;
      if (applied) slips_taken_r <= slips_taken_r + 1'b1;
    end
  end

  a_slips_counted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_run)
    (slips_sent_r - slips_taken_r) == 8'(held_r));
`endif
  a_offset_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    active |-> (offset_r >= 0 && offset_r <= 2));
  a_distinct_symbols :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (chip_a_r.valid && chip_b_r.valid) |-> (chip_a_r.sym != chip_b_r.sym));
  // The combiner must have read the held block before row 15 of the next
  // block overwrites it
  a_no_overrun :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_run)
    (o_req && !i_ack) |-> !((chip_a_r.valid && chip_a_r.last) || (chip_b_r.valid && chip_b_r.last)));
  a_ack_with_req :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_run) i_ack |-> o_req);

endmodule
