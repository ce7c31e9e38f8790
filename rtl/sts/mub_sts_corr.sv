// =============================================================================
// mub_sts_corr.sv : STS correlator over 64 lags and energy
// =============================================================================

module mub_sts_corr
  import mub_pkg::*;
#(
    parameter int TAP_SLOT = 0
) (
    input logic i_clk,
    input logic i_rst_n,

    // Frame control
    input logic                   i_clear,
    input logic                   i_start,
    input logic [     SIDX_W-1:0] i_sfd_idx,
    input logic [            1:0] i_seg,
    input logic [STS_SEG_MAX-1:0] i_mask,

    // Samples and their index
    input mub_smp_s i_smp,

    // Chips from the generator, the next one in bit 0
    input  logic [1:0] i_chip_valid,
    input  logic [1:0] i_chip,
    output logic [1:0] o_take,

    // Results
    output logic                           o_last,
    output logic                           o_done,
    output logic        [STS_ENERGY_W-1:0] o_energy,
    input  logic                           i_rotate,
    output logic signed [   STS_ACC_W-1:0] o_head_re,
    output logic signed [   STS_ACC_W-1:0] o_head_im,
    output cplx22_t                        o_tap
);

  // ===========================================================================
  // Sizes
  // ===========================================================================
  // Lane i at lag slot l reads window slot 2 - i + l
  localparam int WIN = STS_LAGS + LANES - 1;

  // Sample of chip start j (relative to segment 0's chips) at lag slot 0
  localparam int LEAD = STS_GAP_SAMPLES + STS_LAG_FIRST;

  // Last sample any lag needs, after sfd_idx, less 5120 N_seg
  localparam int LAST_AFTER = STS_LAGS + STS_LAG_FIRST - 1;

  // Lane 2 of the next beat, seen from lane 0 of this one
  localparam int AHEAD = 2 * LANES - 1;

  localparam int CHIP_SAMPLES = 2 * STS_SEG_CHIPS;
  localparam int POS_W = 14;
  localparam int SUM_W = FE_W + 2;

  // Last sample of a segment that any lag reads, as a window position
  localparam int PAIR_END_LAST = CHIP_SAMPLES + STS_LAGS - 2;

  localparam int PAIR_SQ_W = 2 * STS_PAIR_W;
  localparam int LANE_E_W = PAIR_SQ_W + 1;
  localparam int BEAT_E_W = LANE_E_W + 1;

  typedef enum logic [1:0] {
    C_IDLE,
    C_ARMED,
    C_RUN,
    C_DRAIN
  } corr_e;

  // ===========================================================================
  // Frame state
  // ===========================================================================
  corr_e                         state_r;
  logic        [     SIDX_W-1:0] base_r;
  logic        [     SIDX_W-1:0] last_r;
  logic        [            1:0] last_seg_r;
  logic        [STS_SEG_MAX-1:0] mask_r;
  logic signed [      POS_W-1:0] pos_r;
  logic        [            2:0] seg_r;
  logic                          hold_r;
  logic        [     SIDX_W-1:0] lead_diff;
  logic        [     SIDX_W-1:0] last_diff;
  logic        [     SIDX_W-1:0] last_nxt;
  logic                          run_begin;
  logic                          run_end;
  logic                          win_empty;
  logic        [            1:0] done_r;

  always_comb begin
    case (i_seg)
      2'd0:    last_nxt = i_sfd_idx + SIDX_W'(STS_SEG_SAMPLES + LAST_AFTER);
      2'd1:    last_nxt = i_sfd_idx + SIDX_W'(2 * STS_SEG_SAMPLES + LAST_AFTER);
      default: last_nxt = i_sfd_idx + SIDX_W'(STS_SEG_MAX * STS_SEG_SAMPLES + LAST_AFTER);
    endcase
  end

  // The first window position comes with the beat after the one in which
  // lane 0 lies two samples or less before position 0
  assign lead_diff = i_smp.idx + SIDX_W'(AHEAD) - base_r;
  assign run_begin = (state_r == C_ARMED) && i_smp.valid && (lead_diff < SIDX_W'(LANES));
  assign run_end   = (state_r == C_RUN) && (seg_r == {1'b0, last_seg_r})
                   && (pos_r >= POS_W'(CHIP_SAMPLES - LANES));

  assign last_diff = last_r - i_smp.idx;
  assign o_last = (state_r != C_IDLE) && i_smp.valid && (last_diff < SIDX_W'(LANES));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      state_r <= C_IDLE;
      done_r  <= '0;
    end else begin
      // The energy settles one clock after the window drains, so done waits for it
      done_r <= {done_r[0], 1'b0};
      case (state_r)
        C_ARMED: if (run_begin) state_r <= C_RUN;
        C_RUN:   if (run_end) state_r <= C_DRAIN;
        C_DRAIN: begin
          if (win_empty) begin
            state_r   <= C_IDLE;
            done_r[0] <= 1'b1;
          end
        end
        default: ;
      endcase
      if (i_start) begin
        state_r <= C_ARMED;
        done_r  <= '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      base_r     <= '0;
      last_r     <= '0;
      last_seg_r <= '0;
      mask_r     <= '0;
      pos_r      <= '0;
      seg_r      <= '0;
    end else begin
      if (i_start) begin
        base_r     <= i_sfd_idx + SIDX_W'(LEAD);
        last_r     <= last_nxt;
        last_seg_r <= (i_seg == 2'd0) ? 2'd0 : (i_seg == 2'd1) ? 2'd1 : 2'd3;
        mask_r     <= i_mask;
      end
      if (run_begin) begin
        pos_r <= POS_W'(signed'(lead_diff[POS_W-1:0])) - POS_W'(LANES - 1);
        seg_r <= '0;
      end else if ((state_r == C_RUN) || (state_r == C_DRAIN)) begin
        if (pos_r >= POS_W'(STS_SEG_SAMPLES - LANES)) begin
          pos_r <= pos_r + POS_W'(LANES - STS_SEG_SAMPLES);
          seg_r <= seg_r + 3'd1;
        end else begin
          pos_r <= pos_r + POS_W'(LANES);
        end
      end
    end
  end

  // ===========================================================================
  // New window positions, one per lane
  // ===========================================================================
  // Position p of a segment holds half of chip p / 2 for p below 4096 and is
  // silent above. An even position takes the next chip, an odd one repeats
  // the chip of the position before it. The position counts on through the
  // drain, where the energy still takes the samples of the last lags.
  logic [LANES-1:0] new_en;
  logic [LANES-1:0] new_first;
  logic [LANES-1:0] new_neg;
  logic [LANES-1:0] pair_in;
  logic [LANES-1:0] lane_on;
  logic [LANES-1:0] seg_first;
  logic [      1:0] take;

  always_comb begin
    logic signed [POS_W-1:0] lane_pos;
    logic        [      2:0] lane_seg;
    logic                    prev_neg;
    take     = '0;
    prev_neg = hold_r;
    for (int lane = 0; lane < LANES; lane++) begin
      lane_pos = pos_r + POS_W'(lane);
      lane_seg = seg_r;
      if (lane_pos >= POS_W'(STS_SEG_SAMPLES)) begin
        lane_pos = lane_pos - POS_W'(STS_SEG_SAMPLES);
        lane_seg = lane_seg + 3'd1;
      end
      new_en[lane] = (state_r == C_RUN) && (lane_pos >= 0) && (lane_pos < POS_W'(CHIP_SAMPLES))
                   && (lane_seg <= {1'b0, last_seg_r});
      new_first[lane] = new_en[lane] && !lane_pos[0];
      lane_on[lane] = mask_r[lane_seg[1:0]];
      seg_first[lane] = new_en[lane] && (lane_pos == 0);
      pair_in[lane]   = ((state_r == C_RUN) || (state_r == C_DRAIN))
                      && (lane_pos >= POS_W'(1)) && (lane_pos <= POS_W'(PAIR_END_LAST))
                      && (lane_seg <= {1'b0, last_seg_r}) && lane_on[lane];
      if (new_first[lane]) begin
        new_neg[lane] = (take == 2'd0) ? i_chip[0] : i_chip[1];
        take          = take + 2'd1;
      end else begin
        new_neg[lane] = prev_neg;
      end
      prev_neg = new_neg[lane];
    end
  end

  assign o_take = take;

  // ===========================================================================
  // Window and sample stage
  // ===========================================================================
  logic   [  WIN-1:0] win_en_r;
  logic   [  WIN-1:0] win_neg_r;
  logic               win_on_r;
  logic   [  WIN-1:0] win_sum_en;
  logic   [LANES-1:0] pair_in_r;
  logic               pair_odd_r;
  cplx8_t [LANES-1:0] smp_r;
  cplx8_t             smp_prev_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear || i_start) begin
      win_en_r   <= '0;
      win_on_r   <= 1'b0;
      pair_in_r  <= '0;
      pair_odd_r <= 1'b0;
      hold_r     <= 1'b0;
    end else begin
      for (int lane = 0; lane < LANES; lane++) begin
        win_en_r[LANES-1-lane] <= new_en[lane];
      end
      if (new_en != '0) win_on_r <= (new_en & lane_on) != '0;
      win_en_r[WIN-1:LANES] <= win_en_r[WIN-1-LANES:0];
      pair_in_r             <= pair_in;
      pair_odd_r            <= !pos_r[0];
      hold_r                <= new_neg[LANES-1];
    end
  end

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      win_neg_r[LANES-1-lane] <= new_neg[lane];
    end
    win_neg_r[WIN-1:LANES] <= win_neg_r[WIN-1-LANES:0];
    smp_r                  <= i_smp.s;
    smp_prev_r             <= smp_r[LANES-1];
  end

  assign win_empty  = (win_en_r == '0);

  // Segment mask. Every enabled position in the window belongs to one
  // segment, because the gap between segments is longer than the window, so
  // the flag of the newest one gates them all. The window itself and the
  // takes never depend on the mask.
  assign win_sum_en = win_on_r ? win_en_r : '0;

  // ===========================================================================
  // Lag sums and accumulators
  // ===========================================================================
  logic signed [STS_ACC_W-1:0] acc_re_r[STS_LAGS];
  logic signed [STS_ACC_W-1:0] acc_im_r[STS_LAGS];

  for (genvar lag = 0; lag < STS_LAGS; lag++) begin : g_lag
    logic signed [SUM_W-1:0] sum_re;
    logic signed [SUM_W-1:0] sum_im;
    logic signed [SUM_W-1:0] sum_re_r;
    logic signed [SUM_W-1:0] sum_im_r;

    always_comb begin
      sum_re = '0;
      sum_im = '0;
      for (int lane = 0; lane < LANES; lane++) begin
        if (win_sum_en[LANES-1-lane+lag]) begin
          if (win_neg_r[LANES-1-lane+lag]) begin
            sum_re = sum_re - SUM_W'(smp_r[lane].re);
            sum_im = sum_im - SUM_W'(smp_r[lane].im);
          end else begin
            sum_re = sum_re + SUM_W'(smp_r[lane].re);
            sum_im = sum_im + SUM_W'(smp_r[lane].im);
          end
        end
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || i_start) begin
        sum_re_r <= '0;
        sum_im_r <= '0;
      end else begin
        sum_re_r <= sum_re;
        sum_im_r <= sum_im;
      end
    end

    // The ring turns toward slot 0 for the read-out, one lag per rotation
    always_ff @(posedge i_clk) begin
      if (!i_rst_n || i_start) begin
        acc_re_r[lag] <= '0;
        acc_im_r[lag] <= '0;
      end else if (i_rotate) begin
        acc_re_r[lag] <= acc_re_r[(lag+1)%STS_LAGS];
        acc_im_r[lag] <= acc_im_r[(lag+1)%STS_LAGS];
      end else begin
        acc_re_r[lag] <= acc_re_r[lag] + STS_ACC_W'(sum_re_r);
        acc_im_r[lag] <= acc_im_r[lag] + STS_ACC_W'(sum_im_r);
      end
    end
  end

  assign o_head_re = acc_re_r[0];
  assign o_head_im = acc_im_r[0];
  assign o_tap.re  = acc_re_r[TAP_SLOT];
  assign o_tap.im  = acc_im_r[TAP_SLOT];

  // ===========================================================================
  // Energy of both pair parities
  // ===========================================================================
  // The pair ending on lane i starts one sample before it, and lane 0 pairs
  // with the last beat's lane 2. A pair ending on an even window position
  // starts on an odd one and belongs to E_1. Lanes 0 and 2 of a beat always
  // share a parity and lane 1 has the other.
  logic signed [  STS_PAIR_W-1:0] pair_re_r     [LANES];
  logic signed [  STS_PAIR_W-1:0] pair_im_r     [LANES];
  logic                           pair_odd_d_r;
  logic        [    LANE_E_W-1:0] pair_sq       [LANES];
  logic        [    BEAT_E_W-1:0] outer_energy;
  logic        [STS_ENERGY_W-1:0] energy_even_r;
  logic        [STS_ENERGY_W-1:0] energy_odd_r;
  logic        [STS_ENERGY_W-1:0] energy_r;

  // Pair sums
  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      cplx8_t older;
      older = (lane == 0) ? smp_prev_r : smp_r[lane-1];
      if (!i_rst_n || i_start || !pair_in_r[lane]) begin
        pair_re_r[lane] <= '0;
        pair_im_r[lane] <= '0;
      end else begin
        pair_re_r[lane] <= STS_PAIR_W'(older.re) + STS_PAIR_W'(smp_r[lane].re);
        pair_im_r[lane] <= STS_PAIR_W'(older.im) + STS_PAIR_W'(smp_r[lane].im);
      end
    end
    pair_odd_d_r <= pair_odd_r;
  end

  // Squared magnitudes and parity sums
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      pair_sq[lane] = LANE_E_W'(PAIR_SQ_W'(pair_re_r[lane] * pair_re_r[lane]))
                    + LANE_E_W'(PAIR_SQ_W'(pair_im_r[lane] * pair_im_r[lane]));
    end
  end

  assign outer_energy = BEAT_E_W'(pair_sq[0]) + BEAT_E_W'(pair_sq[LANES-1]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      energy_even_r <= '0;
      energy_odd_r  <= '0;
    end else if (pair_odd_d_r) begin
      energy_even_r <= energy_even_r + STS_ENERGY_W'(pair_sq[1]);
      energy_odd_r  <= energy_odd_r + STS_ENERGY_W'(outer_energy);
    end else begin
      energy_even_r <= energy_even_r + STS_ENERGY_W'(outer_energy);
      energy_odd_r  <= energy_odd_r + STS_ENERGY_W'(pair_sq[1]);
    end
  end

  // Larger parity
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      energy_r <= '0;
    end else begin
      energy_r <= (energy_odd_r > energy_even_r) ? energy_odd_r : energy_even_r;
    end
  end

  assign o_energy = energy_r;
  assign o_done   = done_r[1];

  // ===========================================================================
  // Assertions
  // ===========================================================================
  chips_ready_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_take <= {1'b0, i_chip_valid[0]} + {1'b0, i_chip_valid[1]});

  start_in_time_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == C_ARMED) && i_smp.valid |-> lead_diff[SIDX_W-1] || (lead_diff < SIDX_W'(LANES)));

  samples_unbroken_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (state_r == C_RUN) |-> i_smp.valid);

  rotate_when_idle_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rotate |-> (state_r == C_IDLE));

  window_one_segment_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (seg_first != '0) |-> win_empty);

  pairs_have_samples_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (pair_in != '0) |-> i_smp.valid);

endmodule
