// =============================================================================
// mub_fe_agc.sv : digital AGC driving the amplifier gain word
// =============================================================================

module mub_fe_agc
  import mub_pkg::*;
(
    input  logic                              i_clk,
    input  logic                              i_rst_n,
    // Only the AGC fields are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  mub_live_s                         i_live,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                              i_hold,
    input  logic      [ LANES-1:0][ADC_W-1:0] i_adc_re,
    input  logic      [ LANES-1:0][ADC_W-1:0] i_adc_im,
    output logic      [GAIN_W-1:0]            o_gain
);

  localparam int WIN_LOG2 = 6;
  localparam int SQ_W = 2 * ADC_W;
  localparam int CLK_POW_W = SQ_W + 3;
  localparam int POW_W = CLK_POW_W + WIN_LOG2;
  localparam int CLIP_W = 8;
  localparam int CLIP_LIMIT = 2;
  localparam int GAIN_MAX = 2 ** GAIN_W - 1;
  localparam int STEP_W = GAIN_W + 2;

  localparam logic signed [ADC_W-1:0] ADC_TOP = ADC_W'(2 ** (ADC_W - 1) - 1);
  localparam logic signed [ADC_W-1:0] ADC_BOTTOM = ADC_W'(-(2 ** (ADC_W - 1)));

  typedef enum logic [1:0] {
    AG_MEASURE,
    AG_DECIDE,
    AG_BLANK
  } agc_state_e;

  // ===========================================================================
  // Power and clipping per clock
  // ===========================================================================
  logic [       SQ_W:0] lane_pow_a1 [LANES];
  logic [          1:0] lane_clip_a1[LANES];
  logic [CLK_POW_W-1:0] clk_pow_a2;
  logic [          2:0] clk_clip_a2;

  function automatic logic clipped(logic signed [ADC_W-1:0] value);
    return (value == ADC_TOP) || (value == ADC_BOTTOM);
  endfunction

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      logic signed [ADC_W-1:0] re;
      logic signed [ADC_W-1:0] im;
      logic        [ SQ_W-1:0] re_sq;
      logic        [ SQ_W-1:0] im_sq;
      re    = i_adc_re[lane];
      im    = i_adc_im[lane];
      re_sq = SQ_W'(re * re);
      im_sq = SQ_W'(im * im);
      lane_pow_a1[lane]  <= (SQ_W + 1)'(re_sq) + (SQ_W + 1)'(im_sq);
      lane_clip_a1[lane] <= 2'(clipped(re)) + 2'(clipped(im));
    end
    clk_pow_a2  <= CLK_POW_W'(lane_pow_a1[0]) + CLK_POW_W'(lane_pow_a1[1])
                 + CLK_POW_W'(lane_pow_a1[2]);
    clk_clip_a2 <= 3'(lane_clip_a1[0]) + 3'(lane_clip_a1[1]) + 3'(lane_clip_a1[2]);
  end

  // ===========================================================================
  // Window, decision and blanking
  // ===========================================================================
  agc_state_e                 state_r;
  logic        [WIN_LOG2-1:0] count_r;
  logic        [         5:0] blank_r;
  logic        [   POW_W-1:0] pow_r;
  logic        [  CLIP_W-1:0] clip_r;
  logic        [  GAIN_W-1:0] gain_r;
  logic        [   POW_W-1:0] target;
  logic signed [  STEP_W-1:0] step;
  logic signed [  STEP_W-1:0] next_gain;

  // Window target is agc_target per sample times 192 samples
  assign target = (POW_W'(i_live.agc_target) << 7) + (POW_W'(i_live.agc_target) << 6);

  always_comb begin
    if (clip_r > CLIP_W'(CLIP_LIMIT)) begin
      step = -STEP_W'(6);
    end else if (pow_r > (target << 2)) begin
      step = -STEP_W'(6);
    end else if (pow_r > (target << 1)) begin
      step = -STEP_W'(3);
    end else if (pow_r > target + (target >> 2)) begin
      step = -STEP_W'(1);
    end else if (pow_r < (target >> 2)) begin
      step = STEP_W'(6);
    end else if (pow_r < (target >> 1)) begin
      step = STEP_W'(3);
    end else if (pow_r < target - (target >> 2)) begin
      step = STEP_W'(1);
    end else begin
      step = '0;
    end
    next_gain = STEP_W'(gain_r) + step;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= AG_MEASURE;
      count_r <= '0;
      blank_r <= '0;
      pow_r   <= '0;
      clip_r  <= '0;
      gain_r  <= '0;
    end else if (!i_live.agc_enable) begin
      state_r <= AG_MEASURE;
      count_r <= '0;
      pow_r   <= '0;
      clip_r  <= '0;
      gain_r  <= i_live.gain_manual;
    end else begin
      case (state_r)

        AG_MEASURE: begin
          pow_r   <= (count_r == '0) ? POW_W'(clk_pow_a2) : pow_r + POW_W'(clk_pow_a2);
          clip_r  <= (count_r == '0) ? CLIP_W'(clk_clip_a2) : clip_r + CLIP_W'(clk_clip_a2);
          count_r <= count_r + 1'b1;
          if (count_r == '1) begin
            state_r <= AG_DECIDE;
          end
        end

        // Clipping attacks fast, then the amplifier gets the blanking time to settle
        AG_DECIDE: begin
          if (i_hold || step == '0) begin
            state_r <= AG_MEASURE;
          end else begin
            if (next_gain < 0) begin
              gain_r <= '0;
            end else if (next_gain > STEP_W'(GAIN_MAX)) begin
              gain_r <= GAIN_W'(GAIN_MAX);
            end else begin
              gain_r <= GAIN_W'(next_gain);
            end
            blank_r <= i_live.agc_blank;
            state_r <= AG_BLANK;
          end
        end

        AG_BLANK: begin
          blank_r <= blank_r - 1'b1;
          if (blank_r == '0) begin
            state_r <= AG_MEASURE;
          end
        end

        default: state_r <= AG_MEASURE;

      endcase
    end
  end

  assign o_gain = gain_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  hold_freezes_gain_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_hold && i_live.agc_enable && $past(
      i_live.agc_enable
  ) && $past(
      i_hold
  ) |-> $stable(
      gain_r
  ));

endmodule
