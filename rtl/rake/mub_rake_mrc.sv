// =============================================================================
// mub_rake_mrc.sv : block-rate maximal-ratio combining of finger blocks
// =============================================================================

module mub_rake_mrc
  import mub_pkg::*;
  import mub_rake_pkg::*;
(
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  logic                           i_run,
    input  logic        [FINGERS-1:0]      i_req,
    input  logic        [FINGERS-1:0][1:0] i_slot,
    input  desp_block_t [FINGERS-1:0]      i_hold,
    input  cplx16_t     [FINGERS-1:0]      i_tap,
    input  tap_diff_t   [FINGERS-1:0]      i_early,
    input  tap_diff_t   [FINGERS-1:0]      i_late,
    input  delta_t      [FINGERS-1:0]      i_delta,
    input  logic        [FINGER_IW:0]      i_used,
    input  logic                           i_take,
    output logic        [FINGERS-1:0]      o_ack,
    output logic                           o_ready,
    output comb_block_t                    o_block,
    output logic        [ENERGY_W-1:0]     o_energy
);

  localparam int PAIRS = MCIDS_SYMBOLS / 2;
  localparam int PAIR_IW = $clog2(PAIRS);

  // ---------------------------------------------------------------------------
  // Finger scheduler
  // ---------------------------------------------------------------------------
  // One finger at a time hands its 16 symbols to the two multipliers, two per
  // clock. The lowest requesting finger goes first. Each finger asks once a
  // block, so none waits more than 15 turns of 8 clocks.
  logic                 busy_r;
  logic [FINGER_IW-1:0] finger_r;
  logic [          1:0] slot_r;
  logic [  PAIR_IW-1:0] pair_r;
  logic [FINGER_IW-1:0] pick;
  logic                 last_pair;

  always_comb begin
    pick = '0;
    for (int f = FINGERS - 1; f >= 0; f--) begin
      if (i_req[f]) pick = FINGER_IW'(f);
    end
  end

  assign last_pair = (pair_r == PAIR_IW'(PAIRS - 1));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_run) begin
      busy_r   <= 1'b0;
      finger_r <= '0;
      slot_r   <= '0;
      pair_r   <= '0;
    end else if (!busy_r) begin
      if (|i_req) begin
        busy_r   <= 1'b1;
        finger_r <= pick;
        slot_r   <= i_slot[pick];
        pair_r   <= '0;
      end
    end else begin
      pair_r <= pair_r + 1'b1;
      if (last_pair) busy_r <= 1'b0;
    end
  end

  always_comb begin
    o_ack = '0;
    o_ack[finger_r] = busy_r && last_pair;
  end

  // ---------------------------------------------------------------------------
  // Operand fetch
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic               valid;
    logic               last;
    logic [1:0]         slot;
    logic [PAIR_IW-1:0] pair;
  } op_t;

  op_t                          fetch_r;
  desp_t     [1:0]              y_r;
  cplx16_t                      tap_r;
  tap_diff_t                    diff_r;
  logic      [DELTA_ABS_W-1:0]  delta_abs_r;
  delta_t                       delta;

  assign delta = i_delta[finger_r];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_run) begin
      fetch_r <= '0;
    end else begin
      fetch_r.valid <= busy_r;
      fetch_r.last  <= last_pair;
      fetch_r.slot  <= slot_r;
      fetch_r.pair  <= pair_r;
    end
  end

  always_ff @(posedge i_clk) begin
    y_r[0]      <= i_hold[finger_r][{pair_r, 1'b0}];
    y_r[1]      <= i_hold[finger_r][{pair_r, 1'b1}];
    tap_r       <= i_tap[finger_r];
    diff_r      <= delta[DELTA_W-1] ? i_late[finger_r] : i_early[finger_r];
    delta_abs_r <= DELTA_ABS_W'(delta[DELTA_W-1] ? -delta : delta);
  end

  // ---------------------------------------------------------------------------
  // Weight for the block's offset
  // ---------------------------------------------------------------------------
  // The tap is moved toward the neighbouring bin's tap on the side the path
  // has moved to, in proportion to the offset in samples, by the step that
  // mub_rake gives for that side.
  localparam logic signed [PART_W-1:0] PART_HALF = PART_W'(2 ** (DELTA_FRAC - 1));

  op_t                            interp_r;
  desp_t       [1:0]              y_i_r;
  cplx16_t                        tap_i_r;
  logic signed [PART_W-1:0]       part_re_r;
  logic signed [PART_W-1:0]       part_im_r;
  op_t                            weight_r;
  desp_t       [1:0]              y_w_r;
  cplx16_t                        w_r;

  function automatic logic signed [TAP_W-1:0] moved(input logic signed [TAP_W-1:0] tap,
                                                    input logic signed [PART_W-1:0] part);
    logic signed [PART_W-1:0] sum;
    sum = PART_W'(tap) + ((part + PART_HALF) >>> DELTA_FRAC);
    if (sum > PART_W'(2 ** (TAP_W - 1) - 1)) return {1'b0, {(TAP_W - 1) {1'b1}}};
    if (sum < -PART_W'(2 ** (TAP_W - 1))) return {1'b1, {(TAP_W - 1) {1'b0}}};
    return TAP_W'(sum);
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_run) begin
      interp_r <= '0;
      weight_r <= '0;
    end else begin
      interp_r <= fetch_r;
      weight_r <= interp_r;
    end
  end

  always_ff @(posedge i_clk) begin
    y_i_r     <= y_r;
    tap_i_r   <= tap_r;
    part_re_r <= diff_r.re * signed'({1'b0, delta_abs_r});
    part_im_r <= diff_r.im * signed'({1'b0, delta_abs_r});
    y_w_r     <= y_i_r;
    w_r.re    <= moved(tap_i_r.re, part_re_r);
    w_r.im    <= moved(tap_i_r.im, part_im_r);
  end

  // ---------------------------------------------------------------------------
  // Conjugate-tap multipliers
  // ---------------------------------------------------------------------------
  op_t                      mult_r;
  logic signed [PROD_W-1:0] p_rr_r [2];
  logic signed [PROD_W-1:0] p_ii_r [2];
  logic signed [PROD_W-1:0] p_ri_r [2];
  logic signed [PROD_W-1:0] p_ir_r [2];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_run) mult_r <= '0;
    else mult_r <= weight_r;
  end

  always_ff @(posedge i_clk) begin
    for (int n = 0; n < 2; n++) begin
      p_rr_r[n] <= w_r.re * y_w_r[n].re;
      p_ii_r[n] <= w_r.im * y_w_r[n].im;
      p_ri_r[n] <= w_r.re * y_w_r[n].im;
      p_ir_r[n] <= w_r.im * y_w_r[n].re;
    end
  end

  // ---------------------------------------------------------------------------
  // Product sums, rounded
  // ---------------------------------------------------------------------------
  localparam logic signed [PROD_W:0] HALF = (PROD_W + 1)'(1) <<< (PROD_SHIFT - 1);

  op_t                       sum_r;
  logic signed [WPROD_W-1:0] v_re_r [2];
  logic signed [WPROD_W-1:0] v_im_r [2];
  logic signed [   PROD_W:0] full_re[2];
  logic signed [   PROD_W:0] full_im[2];

  always_comb begin
    for (int n = 0; n < 2; n++) begin
      full_re[n] = (PROD_W + 1)'(p_rr_r[n]) + (PROD_W + 1)'(p_ii_r[n]) + HALF;
      full_im[n] = (PROD_W + 1)'(p_ri_r[n]) - (PROD_W + 1)'(p_ir_r[n]) + HALF;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_run) sum_r <= '0;
    else sum_r <= mult_r;
  end

  // Weight energy of the block, once per finger
  localparam int SQUARE_W = 2 * TAP_W;

  logic [SQUARE_W-1:0] square_re_r;
  logic [SQUARE_W-1:0] square_im_r;
  logic [  SQUARE_W:0] square_r;

  always_ff @(posedge i_clk) begin
    square_re_r <= SQUARE_W'(w_r.re * w_r.re);
    square_im_r <= SQUARE_W'(w_r.im * w_r.im);
    square_r    <= (SQUARE_W + 1)'(square_re_r) + (SQUARE_W + 1)'(square_im_r);
  end

  always_ff @(posedge i_clk) begin
    for (int n = 0; n < 2; n++) begin
      v_re_r[n] <= WPROD_W'(full_re[n] >>> PROD_SHIFT);
      v_im_r[n] <= WPROD_W'(full_im[n] >>> PROD_SHIFT);
    end
  end

  // ---------------------------------------------------------------------------
  // Combining buffer
  // ---------------------------------------------------------------------------
  // Three block slots. A slot is released once every used finger has added
  // its block, and it is cleared when the tracking stage takes it.
  comb_block_t               buf_r   [SLOTS];
  logic        [ENERGY_W-1:0] energy_r[SLOTS];
  logic        [FINGER_IW:0] count_r [SLOTS];
  logic        [        1:0] head_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_run) begin
      for (int s = 0; s < SLOTS; s++) begin
        buf_r[s]    <= '0;
        energy_r[s] <= '0;
        count_r[s]  <= '0;
      end
      head_r <= '0;
    end else begin
      for (int s = 0; s < SLOTS; s++) begin
        if (sum_r.valid && sum_r.slot == 2'(s)) begin
          for (int n = 0; n < 2; n++) begin
            buf_r[s][{sum_r.pair, n[0]}].re <= buf_r[s][{sum_r.pair, n[0]}].re + COMB_W'(v_re_r[n]);
            buf_r[s][{sum_r.pair, n[0]}].im <= buf_r[s][{sum_r.pair, n[0]}].im + COMB_W'(v_im_r[n]);
          end
          if (sum_r.last) begin
            count_r[s]  <= count_r[s] + 1'b1;
            energy_r[s] <= energy_r[s] + ENERGY_W'(square_r);
          end
        end
        if (i_take && head_r == 2'(s)) begin
          buf_r[s]    <= '0;
          energy_r[s] <= '0;
          count_r[s]  <= '0;
        end
      end
      if (i_take) head_r <= (head_r == 2'd2) ? 2'd0 : head_r + 1'b1;
    end
  end

  logic [FINGER_IW:0] head_count;

  always_comb begin
    unique case (head_r)
      2'd1: begin
        head_count = count_r[1];
        o_block    = buf_r[1];
        o_energy   = energy_r[1];
      end
      2'd2: begin
        head_count = count_r[2];
        o_block    = buf_r[2];
        o_energy   = energy_r[2];
      end
      default: begin
        head_count = count_r[0];
        o_block    = buf_r[0];
        o_energy   = energy_r[0];
      end
    endcase
  end

  assign o_ready = (i_used != '0) && (head_count == i_used);

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  a_take_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_run) i_take |-> o_ready);
  a_no_clash :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_run)
    !(i_take && sum_r.valid && (sum_r.slot == head_r)));
  a_count_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_run) head_count <= i_used);
  a_slot_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_run) busy_r |-> slot_r != 2'd3);

endmodule
