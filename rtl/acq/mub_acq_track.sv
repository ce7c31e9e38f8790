// =============================================================================
// mub_acq_track.sv : pair window capture and peak centroid
// =============================================================================

module mub_acq_track
  import mub_pkg::*;
  import mub_acq_pkg::*;
(
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic                    i_flush,
    input  logic                    i_arm,
    input  logic       [SIDX_W-1:0] i_first,
    input  logic       [       2:0] i_cap_slot,
    input  logic                    i_confirm,
    input  metric_s                 i_metric,
    output logic                    o_done,
    output logic                    o_found,
    output logic       [ POS_W-1:0] o_pos,
    output pair_vals_s              o_vals
);

  localparam int DIV_STEPS = 7;
  localparam int SUM_W = WIN_W + 2;
  localparam int NUM_W = WIN_W + 4;
  localparam int DIVD_W = NUM_W + 5;
  localparam int QUOT_W = DIV_STEPS;

  typedef enum logic [3:0] {
    TK_IDLE,
    TK_CAPTURE,
    TK_ARGMAX,
    TK_SUM,
    TK_SCALE,
    TK_NUM,
    TK_ABS,
    TK_DIV,
    TK_OUT
  } track_state_e;

  track_state_e              state_r;

  // ===========================================================================
  // Window offsets
  // ===========================================================================
  logic         [SIDX_W-1:0] first_r;
  logic         [SIDX_W-1:0] first_lane_r [LANES];
  logic         [SIDX_W-1:0] centre_idx_r;
  logic         [       2:0] cap_slot_r;
  logic                      confirm_r;
  logic         [SIDX_W-1:0] offset_s1    [LANES];
  metric_lane_s [ LANES-1:0] lane_s1;
  logic                      valid_s1;
  logic                      settled_r;

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      offset_s1[lane] <= i_metric.idx - first_lane_r[lane];
    end
    lane_s1 <= i_metric.lane;
  end

  // Offsets need one clock after arming to use the new first index
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_s1  <= 1'b0;
      settled_r <= 1'b0;
    end else begin
      valid_s1  <= i_metric.valid;
      settled_r <= (state_r == TK_CAPTURE) && !i_flush;
    end
  end

  // ===========================================================================
  // Window slots
  // ===========================================================================
  logic       [    WIN_W-1:0] slot_m_r      [WIN_SLOTS];
  logic       [WIN_SLOTS-1:0] slot_det_r;
  pair_vals_s                 vals0_r;
  pair_vals_s                 vals1_r;
  pair_vals_s                 vals_mean_r;
  logic                       window_passed;

  // Lane 2 at or past the last slot, and not more than half the index space
  assign window_passed = valid_s1 && settled_r && !offset_s1[LANES-1][SIDX_W-1]
                       && (offset_s1[LANES-1] >= SIDX_W'(WIN_SLOTS - 1));

  always_ff @(posedge i_clk) begin
    if (state_r == TK_CAPTURE && valid_s1 && settled_r) begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (offset_s1[lane] < SIDX_W'(WIN_SLOTS)) begin
          slot_m_r[offset_s1[lane][2:0]]   <= lane_s1[lane].m;
          slot_det_r[offset_s1[lane][2:0]] <= lane_s1[lane].det;
          if (offset_s1[lane][2:0] == cap_slot_r) begin
            vals0_r <= lane_s1[lane].v;
          end
          if (offset_s1[lane][2:0] == cap_slot_r + 3'd1) begin
            vals1_r <= lane_s1[lane].v;
          end
        end
      end
    end
  end

  // ===========================================================================
  // Centroid over four samples around the centre slot
  // ===========================================================================
  logic        [       2:0] scan_r;
  logic        [       2:0] centre_r;
  logic                     found_r;
  logic        [ WIN_W-1:0] best_m_r;
  logic        [ SUM_W-1:0] low_sum_r;
  logic        [ SUM_W-1:0] high_sum_r;
  logic signed [ SUM_W-1:0] inner_diff_r;
  logic signed [ SUM_W-1:0] outer_diff_r;
  logic signed [ NUM_W-1:0] outer3_r;
  logic        [   SUM_W:0] total_r;
  logic signed [ NUM_W-1:0] num_r;
  logic        [DIVD_W-1:0] rem_r;
  logic        [QUOT_W-1:0] quot_r;
  logic                     neg_r;
  logic        [       2:0] step_r;
  logic        [ POS_W-1:0] pos_r;
  logic                     done_r;

  logic        [ WIN_W-1:0] m0;
  logic        [ WIN_W-1:0] m1;
  logic        [ WIN_W-1:0] m2;
  logic        [ WIN_W-1:0] m3;
  logic        [DIVD_W-1:0] divisor;
  logic signed [ NUM_W-1:0] num_abs;
  logic signed [ POS_W-1:0] frac_pos;

  assign m0 = slot_m_r[centre_r-3'd1];
  assign m1 = slot_m_r[centre_r];
  assign m2 = slot_m_r[centre_r+3'd1];
  assign m3 = slot_m_r[centre_r+3'd2];

  assign num_abs = (num_r < 0) ? -num_r : num_r;
  assign divisor = DIVD_W'(total_r) << step_r;
  assign frac_pos = neg_r ? -POS_W'({quot_r, 10'd0}) : POS_W'({quot_r, 10'd0});

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r      <= TK_IDLE;
      first_r      <= '0;
      centre_idx_r <= '0;
      for (int lane = 0; lane < LANES; lane++) begin
        first_lane_r[lane] <= '0;
      end
      cap_slot_r   <= '0;
      confirm_r    <= 1'b0;
      scan_r       <= '0;
      centre_r     <= 3'd3;
      found_r      <= 1'b0;
      best_m_r     <= '0;
      low_sum_r    <= '0;
      high_sum_r   <= '0;
      inner_diff_r <= '0;
      outer_diff_r <= '0;
      outer3_r     <= '0;
      total_r      <= '0;
      num_r        <= '0;
      rem_r        <= '0;
      quot_r       <= '0;
      neg_r        <= 1'b0;
      step_r       <= '0;
      pos_r        <= '0;
      done_r       <= 1'b0;
    end else begin
      done_r <= 1'b0;

      if (i_flush) begin
        state_r <= TK_IDLE;
      end else begin
        case (state_r)

          TK_IDLE: begin
            if (i_arm) begin
              first_r <= i_first;
              for (int lane = 0; lane < LANES; lane++) begin
                first_lane_r[lane] <= i_first - SIDX_W'(lane);
              end
              cap_slot_r <= i_cap_slot;
              confirm_r  <= i_confirm;
              state_r    <= TK_CAPTURE;
            end
          end

          TK_CAPTURE: begin
            if (window_passed) begin
              scan_r   <= 3'd1;
              centre_r <= 3'd3;
              found_r  <= !confirm_r;
              best_m_r <= '0;
              state_r  <= confirm_r ? TK_ARGMAX : TK_SUM;
            end
          end

          // Confirmation takes the largest detected sample within two of the prediction
          TK_ARGMAX: begin
            if (slot_det_r[scan_r] && (!found_r || slot_m_r[scan_r] > best_m_r)) begin
              found_r  <= 1'b1;
              best_m_r <= slot_m_r[scan_r];
              centre_r <= scan_r;
            end
            scan_r <= scan_r + 3'd1;
            if (scan_r == 3'd5) begin
              state_r <= TK_SUM;
            end
          end

          // A tracked pair without a detected sample around its peak is not measured
          TK_SUM: begin
            vals_mean_r <= vals_mean(vals0_r, vals1_r);
            if (!found_r || (!confirm_r && slot_det_r[5:2] == '0)) begin
              found_r <= 1'b0;
              done_r  <= 1'b1;
              state_r <= TK_IDLE;
            end else begin
              low_sum_r    <= SUM_W'(m0) + SUM_W'(m1);
              high_sum_r   <= SUM_W'(m2) + SUM_W'(m3);
              inner_diff_r <= SUM_W'(m2) - SUM_W'(m1);
              outer_diff_r <= SUM_W'(m3) - SUM_W'(m0);
              state_r      <= TK_SCALE;
            end
          end

          TK_SCALE: begin
            total_r  <= (SUM_W + 1)'(low_sum_r) + (SUM_W + 1)'(high_sum_r);
            outer3_r <= NUM_W'(outer_diff_r) + (NUM_W'(outer_diff_r) <<< 1);
            state_r  <= TK_NUM;
          end

          // Offset from the plateau centre is num / (2 total) samples
          TK_NUM: begin
            num_r   <= NUM_W'(inner_diff_r) + outer3_r;
            state_r <= TK_ABS;
          end

          TK_ABS: begin
            neg_r        <= num_r < 0;
            rem_r        <= DIVD_W'(num_abs) << 5;
            centre_idx_r <= first_r + SIDX_W'(centre_r);
            quot_r       <= '0;
            step_r       <= 3'(DIV_STEPS - 1);
            state_r      <= (total_r == '0) ? TK_OUT : TK_DIV;
          end

          TK_DIV: begin
            if (rem_r >= divisor) begin
              rem_r          <= rem_r - divisor;
              quot_r[step_r] <= 1'b1;
            end
            step_r <= step_r - 3'd1;
            if (step_r == '0) begin
              state_r <= TK_OUT;
            end
          end

          TK_OUT: begin
            pos_r   <= {centre_idx_r, FRAC_W'(0)} + POS_W'(frac_pos);
            done_r  <= 1'b1;
            state_r <= TK_IDLE;
          end

          default: state_r <= TK_IDLE;

        endcase
      end
    end
  end

  assign o_done  = done_r;
  assign o_found = found_r;
  assign o_pos   = pos_r;
  assign o_vals  = vals_mean_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  arm_idle_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_arm && !i_flush |-> state_r == TK_IDLE);

endmodule
