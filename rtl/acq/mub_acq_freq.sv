// =============================================================================
// mub_acq_freq.sv : carrier offset, pair parity and drift rate
// =============================================================================

module mub_acq_freq
  import mub_pkg::*;
  import mub_acq_pkg::*;
(
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_clear,
    input  logic                      i_go,
    input  freq_mode_e                i_mode,
    input  logic                      i_odd,
    input  logic                      i_flip,
    input  pair_vals_s                i_vals,
    input  logic        [        4:0] i_ratio2,
    output logic                      o_busy,
    output logic                      o_fine_done,
    output logic                      o_reject,
    output logic                      o_beta0_neg,
    output logic signed [ FREQ_W-1:0] o_freq,
    output logic signed [DRIFT_W-1:0] o_drift,
    output logic                      o_load
);

  localparam int PROD_W = 2 * CORR_W;
  localparam int SUM_W = PROD_W + 1;

  typedef enum logic [2:0] {
    ST_XA,
    ST_XB,
    ST_YA,
    ST_YB,
    ST_AB
  } step_e;

  typedef enum logic [1:0] {
    Z_COARSE,
    Z_FINE,
    Z_AB,
    Z_REFINE
  } target_e;

  typedef enum logic [3:0] {
    F_IDLE,
    F_ISSUE,
    F_DRAIN,
    F_ANGLE_C,
    F_ANGLE_F,
    F_ANGLE_AB,
    F_ANGLE_R,
    F_SCALE,
    F_APPLY,
    F_SOLVE,
    F_LOAD
  } fstate_e;

  fstate_e          state_r;
  freq_mode_e       mode_r;
  logic             odd_r;
  logic             flip_r;
  pair_vals_s       vals_r;
  cplx17_t          ca_prev_r;
  cplx17_t          cb_prev_r;
  logic       [2:0] step_idx_r;
  logic       [2:0] drain_r;
  logic             wait_r;

  // ===========================================================================
  // Step list
  // ===========================================================================
  logic       [2:0] step_count;
  step_e            step;

  always_comb begin
    case (mode_r)
      FQ_FIRST:  step_count = 3'd3;
      FQ_ACQ:    step_count = 3'd5;
      FQ_LAST:   step_count = 3'd5;
      FQ_REFINE: step_count = 3'd2;
      default:   step_count = 3'd0;
    endcase

    case (mode_r)
      FQ_FIRST: begin
        case (step_idx_r)
          3'd0:    step = ST_XA;
          3'd1:    step = ST_XB;
          default: step = ST_AB;
        endcase
      end
      FQ_REFINE: begin
        step = (step_idx_r == 3'd0) ? ST_YA : ST_YB;
      end
      default: begin
        case (step_idx_r)
          3'd0:    step = ST_XA;
          3'd1:    step = ST_XB;
          3'd2:    step = ST_YA;
          3'd3:    step = ST_YB;
          default: step = ST_AB;
        endcase
      end
    endcase
  end

  // ===========================================================================
  // Product pipeline, u times conj(v)
  // ===========================================================================
  cplx17_t                  u_m1;
  cplx17_t                  v_m1;
  target_e                  target_m1;
  logic                     neg_m1;
  logic                     valid_m1;
  logic signed [PROD_W-1:0] prod_m2   [4];
  target_e                  target_m2;
  logic                     neg_m2;
  logic                     valid_m2;
  logic signed [ SUM_W-1:0] re_m3;
  logic signed [ SUM_W-1:0] im_m3;
  target_e                  target_m3;
  logic                     valid_m3;

  function automatic cplx17_t widen(half_t h);
    widen.re = CORR_W'(h.re);
    widen.im = CORR_W'(h.im);
  endfunction

  always_ff @(posedge i_clk) begin
    case (step)
      ST_XA: begin
        u_m1      <= widen(vals_r.h2a);
        v_m1      <= widen(vals_r.h1a);
        target_m1 <= Z_COARSE;
        neg_m1    <= 1'b0;
      end
      ST_XB: begin
        u_m1      <= widen(vals_r.h2b);
        v_m1      <= widen(vals_r.h1b);
        target_m1 <= Z_COARSE;
        neg_m1    <= 1'b1;
      end
      ST_YA: begin
        u_m1      <= vals_r.ca;
        v_m1      <= ca_prev_r;
        target_m1 <= (mode_r == FQ_REFINE) ? Z_REFINE : Z_FINE;
        neg_m1    <= (mode_r == FQ_REFINE) && flip_r;
      end
      ST_YB: begin
        u_m1      <= vals_r.cb;
        v_m1      <= cb_prev_r;
        target_m1 <= (mode_r == FQ_REFINE) ? Z_REFINE : Z_FINE;
        neg_m1    <= !((mode_r == FQ_REFINE) && flip_r);
      end
      default: begin
        u_m1      <= vals_r.cb;
        v_m1      <= vals_r.ca;
        target_m1 <= Z_AB;
        neg_m1    <= odd_r;
      end
    endcase

    prod_m2[0] <= u_m1.re * v_m1.re;
    prod_m2[1] <= u_m1.im * v_m1.im;
    prod_m2[2] <= u_m1.im * v_m1.re;
    prod_m2[3] <= u_m1.re * v_m1.im;
    target_m2  <= target_m1;
    neg_m2     <= neg_m1;

    if (neg_m2) begin
      re_m3 <= -(SUM_W'(prod_m2[0]) + SUM_W'(prod_m2[1]));
      im_m3 <= SUM_W'(prod_m2[3]) - SUM_W'(prod_m2[2]);
    end else begin
      re_m3 <= SUM_W'(prod_m2[0]) + SUM_W'(prod_m2[1]);
      im_m3 <= SUM_W'(prod_m2[2]) - SUM_W'(prod_m2[3]);
    end
    target_m3 <= target_m2;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_m1 <= 1'b0;
      valid_m2 <= 1'b0;
      valid_m3 <= 1'b0;
    end else begin
      valid_m1 <= (state_r == F_ISSUE) && (step_idx_r < step_count);
      valid_m2 <= valid_m1;
      valid_m3 <= valid_m2;
    end
  end

  // ===========================================================================
  // Accumulators
  // ===========================================================================
  logic signed [ACC_W-1:0] z_re_r[4];
  logic signed [ACC_W-1:0] z_im_r[4];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int i = 0; i < 4; i++) begin
        z_re_r[i] <= '0;
        z_im_r[i] <= '0;
      end
    end else if (i_go && (i_mode == FQ_FIRST)) begin
      for (int i = 0; i < 4; i++) begin
        z_re_r[i] <= '0;
        z_im_r[i] <= '0;
      end
    end else if (i_go && (i_mode == FQ_REFINE)) begin
      z_re_r[Z_REFINE] <= '0;
      z_im_r[Z_REFINE] <= '0;
    end else if (valid_m3) begin
      z_re_r[target_m3] <= z_re_r[target_m3] + ACC_W'(re_m3);
      z_im_r[target_m3] <= z_im_r[target_m3] + ACC_W'(im_m3);
    end
  end

  // ===========================================================================
  // Angles
  // ===========================================================================
  logic                      cordic_start;
  logic                      cordic_done;
  logic signed [ANGLE_W-1:0] cordic_angle;
  target_e                   cordic_sel;
  logic signed [ANGLE_W-1:0] angle_c_r;
  logic signed [ANGLE_W-1:0] angle_f_r;
  logic signed [ANGLE_W-1:0] angle_ab_r;

  always_comb begin
    case (state_r)
      F_ANGLE_C:  cordic_sel = Z_COARSE;
      F_ANGLE_F:  cordic_sel = Z_FINE;
      F_ANGLE_AB: cordic_sel = Z_AB;
      default:    cordic_sel = Z_REFINE;
    endcase
  end

  mub_acq_cordic u_cordic (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_start(cordic_start),
      .i_x    (z_re_r[cordic_sel]),
      .i_y    (z_im_r[cordic_sel]),
      .o_done (cordic_done),
      .o_angle(cordic_angle)
  );

  // ===========================================================================
  // Unwrap, parity and refinement
  // ===========================================================================
  // Coarse angle is per 512 samples, fine and refine per 2,048, a-to-b per 1,024
  logic signed [ ANGLE_W+2:0] coarse4;
  logic signed [ ANGLE_W+3:0] unwrap_diff;
  logic signed [ ANGLE_W+3:0] wraps;
  logic signed [ ANGLE_W+3:0] step_total;
  logic signed [ ANGLE_W-1:0] parity_diff;
  logic signed [  FREQ_W+1:0] refined;
  logic        [         5:0] refine_n_r;
  logic        [        11:0] refine_gain;
  logic signed [ ANGLE_W-1:0] angle_r_r;
  logic signed [ANGLE_W+12:0] step_scaled_r;
  logic signed [  FREQ_W-1:0] freq_r;
  logic                       load_r;
  logic                       fine_done_r;
  logic                       reject_r;
  logic                       beta0_neg_r;

  assign coarse4     = (ANGLE_W + 3)'(angle_c_r) <<< 2;
  assign unwrap_diff = (ANGLE_W + 4)'(coarse4) - (ANGLE_W + 4)'(angle_f_r);
  assign wraps       = (unwrap_diff + (ANGLE_W + 4)'(32768)) >>> 16;
  assign step_total  = (ANGLE_W + 4)'(angle_f_r) + (wraps <<< 16);
  assign parity_diff = angle_ab_r - ANGLE_W'(step_total >>> 1);
  assign refined     = (FREQ_W + 2)'(freq_r) + (FREQ_W + 2)'(step_scaled_r >>> 7);

  // Gain 1/n after n step measurements, so the refinement averages every pair
  // step so far, held at 1/32
  localparam int REFINE_FIRST = 4;
  localparam int REFINE_LAST = 32;
  always_comb begin
    case (refine_n_r)
      6'd4: refine_gain = 12'd1024;
      6'd5: refine_gain = 12'd819;
      6'd6: refine_gain = 12'd683;
      6'd7: refine_gain = 12'd585;
      6'd8: refine_gain = 12'd512;
      6'd9: refine_gain = 12'd455;
      6'd10: refine_gain = 12'd410;
      6'd11: refine_gain = 12'd372;
      6'd12: refine_gain = 12'd341;
      6'd13: refine_gain = 12'd315;
      6'd14: refine_gain = 12'd293;
      6'd15: refine_gain = 12'd273;
      6'd16: refine_gain = 12'd256;
      6'd17: refine_gain = 12'd241;
      6'd18: refine_gain = 12'd228;
      6'd19: refine_gain = 12'd216;
      6'd20: refine_gain = 12'd205;
      6'd21: refine_gain = 12'd195;
      6'd22: refine_gain = 12'd186;
      6'd23: refine_gain = 12'd178;
      6'd24: refine_gain = 12'd171;
      6'd25: refine_gain = 12'd164;
      6'd26: refine_gain = 12'd158;
      6'd27: refine_gain = 12'd152;
      6'd28: refine_gain = 12'd146;
      6'd29: refine_gain = 12'd141;
      6'd30: refine_gain = 12'd137;
      6'd31: refine_gain = 12'd132;
      6'd32: refine_gain = 12'd128;
      default: refine_gain = 12'd128;
    endcase
  end

  assign cordic_start = wait_r && (state_r inside {F_ANGLE_C, F_ANGLE_F, F_ANGLE_AB, F_ANGLE_R});

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r       <= F_IDLE;
      mode_r        <= FQ_FIRST;
      odd_r         <= 1'b0;
      flip_r        <= 1'b0;
      vals_r        <= '0;
      ca_prev_r     <= '0;
      cb_prev_r     <= '0;
      step_idx_r    <= '0;
      drain_r       <= '0;
      wait_r        <= 1'b0;
      angle_c_r     <= '0;
      angle_f_r     <= '0;
      angle_ab_r    <= '0;
      freq_r        <= '0;
      load_r        <= 1'b0;
      fine_done_r   <= 1'b0;
      reject_r      <= 1'b0;
      beta0_neg_r   <= 1'b0;
      refine_n_r    <= 6'(REFINE_FIRST);
      angle_r_r     <= '0;
      step_scaled_r <= '0;
    end else begin
      load_r      <= 1'b0;
      fine_done_r <= 1'b0;
      reject_r    <= 1'b0;

      if (i_clear) begin
        state_r <= F_IDLE;
        freq_r  <= '0;
        load_r  <= 1'b1;
      end else begin
        case (state_r)

          F_IDLE: begin
            if (i_go) begin
              mode_r     <= i_mode;
              odd_r      <= i_odd;
              flip_r     <= i_flip;
              vals_r     <= i_vals;
              step_idx_r <= '0;
              state_r    <= F_ISSUE;
            end
          end

          F_ISSUE: begin
            if (step_idx_r >= step_count) begin
              ca_prev_r <= vals_r.ca;
              cb_prev_r <= vals_r.cb;
              drain_r   <= 3'd4;
              state_r   <= F_DRAIN;
            end else begin
              step_idx_r <= step_idx_r + 3'd1;
            end
          end

          F_DRAIN: begin
            drain_r <= drain_r - 3'd1;
            if (drain_r == '0) begin
              wait_r <= 1'b1;
              case (mode_r)
                FQ_LAST:   state_r <= F_ANGLE_C;
                FQ_REFINE: state_r <= F_ANGLE_R;
                default:   state_r <= F_IDLE;
              endcase
            end
          end

          F_ANGLE_C: begin
            wait_r <= 1'b0;
            if (cordic_done) begin
              angle_c_r <= cordic_angle;
              wait_r    <= 1'b1;
              state_r   <= F_ANGLE_F;
            end
          end

          F_ANGLE_F: begin
            wait_r <= 1'b0;
            if (cordic_done) begin
              angle_f_r <= cordic_angle;
              wait_r    <= 1'b1;
              state_r   <= F_ANGLE_AB;
            end
          end

          F_ANGLE_AB: begin
            wait_r <= 1'b0;
            if (cordic_done) begin
              angle_ab_r <= cordic_angle;
              state_r    <= F_SOLVE;
            end
          end

          // Reject a coarse offset beyond 560 kHz, else unwrap the fine step with it
          F_SOLVE: begin
            fine_done_r <= 1'b1;
            if (angle_c_r > ANGLE_W'(COARSE_LIMIT) || angle_c_r < -ANGLE_W'(COARSE_LIMIT)) begin
              reject_r <= 1'b1;
              state_r  <= F_IDLE;
            end else begin
              beta0_neg_r <= parity_diff[ANGLE_W-1] ^ parity_diff[ANGLE_W-2];
              refine_n_r  <= 6'(REFINE_FIRST);
              freq_r      <= FREQ_W'(step_total) <<< 5;
              state_r     <= F_LOAD;
            end
          end

          F_ANGLE_R: begin
            wait_r <= 1'b0;
            if (cordic_done) begin
              angle_r_r <= cordic_angle;
              state_r   <= F_SCALE;
            end
          end

          F_SCALE: begin
            step_scaled_r <= angle_r_r * signed'({1'b0, refine_gain});
            if (refine_n_r != 6'(REFINE_LAST)) begin
              refine_n_r <= refine_n_r + 6'd1;
            end
            state_r <= F_APPLY;
          end

          F_APPLY: begin
            if (refined > (FREQ_W + 2)'(2 ** (FREQ_W - 1) - 1)) begin
              freq_r <= FREQ_W'(2 ** (FREQ_W - 1) - 1);
            end else if (refined < -(FREQ_W + 2)'(2 ** (FREQ_W - 1))) begin
              freq_r <= FREQ_W'(-(2 ** (FREQ_W - 1)));
            end else begin
              freq_r <= FREQ_W'(refined);
            end
            state_r <= F_LOAD;
          end

          F_LOAD: begin
            load_r  <= 1'b1;
            state_r <= F_IDLE;
          end

          default: state_r <= F_IDLE;

        endcase
      end
    end
  end

  // ===========================================================================
  // Drift rate, -freq * 32 / carrier_ratio2 in 2^-36 sample per sample
  // ===========================================================================
  logic        [       17:0] recip;
  logic signed [       29:0] drift_hi_r;
  logic        [       29:0] drift_lo_r;
  logic signed [       41:0] drift_prod_r;
  logic signed [       41:0] drift_scaled;
  logic signed [DRIFT_W-1:0] drift_r;

  // round(2^20 / carrier_ratio2), held at the ends of the allowed range
  always_comb begin
    case (i_ratio2)
      5'd0, 5'd1, 5'd2, 5'd3, 5'd4, 5'd5, 5'd6: recip = 18'd174763;
      5'd7:    recip = 18'd149797;
      5'd8:    recip = 18'd131072;
      5'd9:    recip = 18'd116508;
      5'd10:   recip = 18'd104858;
      5'd11:   recip = 18'd95325;
      5'd12:   recip = 18'd87381;
      5'd13:   recip = 18'd80660;
      5'd14:   recip = 18'd74898;
      5'd15:   recip = 18'd69905;
      default: recip = 18'd65536;
    endcase
  end

  assign drift_scaled = -(drift_prod_r >>> 15);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drift_hi_r   <= '0;
      drift_lo_r   <= '0;
      drift_prod_r <= '0;
      drift_r      <= '0;
    end else begin
      drift_hi_r   <= signed'(freq_r[FREQ_W-1:12]) * signed'({1'b0, recip});
      drift_lo_r   <= freq_r[11:0] * recip;
      drift_prod_r <= (42'(drift_hi_r) <<< 12) + 42'(drift_lo_r);
      if (drift_scaled > 42'(2 ** (DRIFT_W - 1) - 1)) begin
        drift_r <= DRIFT_W'(2 ** (DRIFT_W - 1) - 1);
      end else if (drift_scaled < -42'(2 ** (DRIFT_W - 1))) begin
        drift_r <= DRIFT_W'(-(2 ** (DRIFT_W - 1)));
      end else begin
        drift_r <= DRIFT_W'(drift_scaled);
      end
    end
  end

  assign o_busy      = state_r != F_IDLE;
  assign o_fine_done = fine_done_r;
  assign o_reject    = reject_r;
  assign o_beta0_neg = beta0_neg_r;
  assign o_freq      = freq_r;
  assign o_drift     = drift_r;
  assign o_load      = load_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  go_idle_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_go && !i_clear |-> state_r == F_IDLE);

endmodule
