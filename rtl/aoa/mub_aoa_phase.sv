// =============================================================================
// mub_aoa_phase.sv : phase difference, angle and magnitudes of one frame
// =============================================================================

module mub_aoa_phase
  import mub_pkg::*;
(
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic                          i_clear,
    input  logic                          i_start,
    input  cplx22_t                       i_port0,
    input  cplx22_t                       i_port1,
    input  logic signed [AOA_ANGLE_W-1:0] i_phase,
    input  logic        [  AOA_MAG_W-1:0] i_spacing,
    output logic                          o_done,
    output logic signed [AOA_ANGLE_W-1:0] o_pdoa,
    output logic signed [AOA_ANGLE_W-1:0] o_angle,
    output logic                          o_clip,
    output logic        [  AOA_MAG_W-1:0] o_mag0,
    output logic        [  AOA_MAG_W-1:0] o_mag1,
    output logic signed [AOA_ANGLE_W-1:0] o_phasor_x,
    output logic signed [AOA_ANGLE_W-1:0] o_phasor_y
);

  // Product z = A_1 conj(A_0), 45 bits, from 22 by 12 bit partial products
  localparam int Z_W = 2 * STS_ACC_W + 1;
  localparam int HALF_W = 11;
  localparam int PART_W = HALF_W + 1;
  localparam int PROD_W = STS_ACC_W + PART_W;
  localparam int MUL_STEPS = 8;
  localparam int STEP_W = 3;

  // Prescale to [-2^29, 2^29) and the CORDIC's width
  localparam int SCALE_BITS = 29;
  localparam int SHIFT_W = 4;
  localparam int LEN_W = 6;
  localparam int CORDIC_W = 33;

  // Sine in Q1.15, square root of 2^30 - s15^2
  localparam int SINE_W = 16;
  localparam int SINE_MAX = 32767;
  localparam int SPACING_HALF_W = AOA_MAG_W / 2;
  localparam int SPACE_PART_W = AOA_ANGLE_W + SPACING_HALF_W + 1;
  localparam int SPACE_W = AOA_ANGLE_W + AOA_MAG_W + 1;
  localparam int SINE_SHIFT = 15;
  localparam int SQ_HI_W = 7;
  localparam int SQ_LO_W = 8;
  localparam int RAD_W = 32;
  localparam int ROOT_W = 16;
  localparam logic [RAD_W-1:0] RAD_ONE = RAD_W'(1) << (2 * SINE_SHIFT);

  // Phasor of the calibration run, 2^14 turned by raw
  localparam logic signed [CORDIC_W-1:0] PHASOR_LEN = CORDIC_W'(1) << 14;

  // Magnitude estimate max + 3 min / 8, reported >> 6
  localparam int RAIL_W = STS_ACC_W;
  localparam int M_W = STS_ACC_W + 1;
  localparam int MAG_SHIFT = 6;

  typedef enum logic [3:0] {
    ST_IDLE,
    ST_MUL,
    ST_SUM,
    ST_ABS,
    ST_SCALE,
    ST_SHIFT,
    ST_PHASE,
    ST_SPACE,
    ST_ROUND,
    ST_SQUARE,
    ST_RADICAND,
    ST_ROOT,
    ST_ANGLE
  } state_e;

  state_e                        state_r;

  // ===========================================================================
  // Operands
  // ===========================================================================
  cplx22_t                       port0_r;
  cplx22_t                       port1_r;
  logic signed [AOA_ANGLE_W-1:0] phase_r;
  logic        [  AOA_MAG_W-1:0] spacing_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      port0_r   <= '0;
      port1_r   <= '0;
      phase_r   <= '0;
      spacing_r <= '0;
    end else if (i_start) begin
      port0_r   <= i_port0;
      port1_r   <= i_port1;
      phase_r   <= i_phase;
      spacing_r <= i_spacing;
    end
  end

  // ===========================================================================
  // Complex product
  // ===========================================================================
  // Step s multiplies a part of A_0 by a rail of A_1: the low half (unsigned)
  // at even s and the high half (signed, weight 2^11) at odd s, for the
  // products a1r a0r, a1i a0i (real part) and a1i a0r, -a1r a0i (imaginary)
  logic        [   STEP_W-1:0] step_r;
  logic signed [   PROD_W-1:0] prod_r;
  logic                        prod_valid_r;
  logic                        prod_high_r;
  logic                        prod_imag_r;
  logic                        prod_neg_r;
  logic signed [      Z_W-1:0] z_re_r;
  logic signed [      Z_W-1:0] z_im_r;

  logic signed [STS_ACC_W-1:0] mul_a;
  logic signed [STS_ACC_W-1:0] mul_b;
  logic signed [   PART_W-1:0] mul_part;
  logic signed [      Z_W-1:0] term;

  always_comb begin
    case (step_r[2:1])
      2'd0: begin
        mul_a = port1_r.re;
        mul_b = port0_r.re;
      end
      2'd1: begin
        mul_a = port1_r.im;
        mul_b = port0_r.im;
      end
      2'd2: begin
        mul_a = port1_r.im;
        mul_b = port0_r.re;
      end
      default: begin
        mul_a = port1_r.re;
        mul_b = port0_r.im;
      end
    endcase

    if (step_r[0]) begin
      mul_part = PART_W'($signed(mul_b[STS_ACC_W-1:HALF_W]));
    end else begin
      mul_part = {1'b0, mul_b[HALF_W-1:0]};
    end

    if (prod_high_r) begin
      term = Z_W'(prod_r) <<< HALF_W;
    end else begin
      term = Z_W'(prod_r);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      prod_valid_r <= 1'b0;
    end else begin
      prod_valid_r <= state_r == ST_MUL;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prod_r      <= '0;
      prod_high_r <= 1'b0;
      prod_imag_r <= 1'b0;
      prod_neg_r  <= 1'b0;
      z_re_r      <= '0;
      z_im_r      <= '0;
    end else begin
      prod_r      <= PROD_W'(mul_a) * PROD_W'(mul_part);
      prod_high_r <= step_r[0];
      prod_imag_r <= step_r[2];
      prod_neg_r  <= step_r[2:1] == 2'd3;

      if (i_start) begin
        z_re_r <= '0;
        z_im_r <= '0;
      end else if (prod_valid_r) begin
        if (prod_imag_r) begin
          z_im_r <= prod_neg_r ? z_im_r - term : z_im_r + term;
        end else begin
          z_re_r <= z_re_r + term;
        end
      end
    end
  end

  // ===========================================================================
  // Prescale
  // ===========================================================================
  // bitlen(max(|z_re|, |z_im|)) is the bit length of |z_re| | |z_im|
  logic [Z_W-2:0] abs_or_r;
  logic [SHIFT_W-1:0] shift_r;
  logic signed [CORDIC_W-1:0] scaled_re_r;
  logic signed [CORDIC_W-1:0] scaled_im_r;

  function automatic logic [Z_W-2:0] magnitude_z(input logic signed [Z_W-1:0] value);
    return (Z_W - 1)'(value[Z_W-1] ? -value : value);
  endfunction

  function automatic logic [LEN_W-1:0] bit_length(input logic [Z_W-2:0] value);
    logic [LEN_W-1:0] length;
    length = '0;
    for (int bit_index = 0; bit_index < Z_W - 1; bit_index++) begin
      if (value[bit_index]) length = LEN_W'(bit_index + 1);
    end
    return length;
  endfunction

  logic [LEN_W-1:0] length;

  assign length = bit_length(abs_or_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      abs_or_r    <= '0;
      shift_r     <= '0;
      scaled_re_r <= '0;
      scaled_im_r <= '0;
    end else begin
      if (state_r == ST_ABS) abs_or_r <= magnitude_z(z_re_r) | magnitude_z(z_im_r);
      if (state_r == ST_SCALE) begin
        shift_r <= (length > LEN_W'(SCALE_BITS)) ? SHIFT_W'(length - LEN_W'(SCALE_BITS)) : '0;
      end
      if (state_r == ST_SHIFT) begin
        scaled_re_r <= CORDIC_W'(z_re_r >>> shift_r);
        scaled_im_r <= CORDIC_W'(z_im_r >>> shift_r);
      end
    end
  end

  // ===========================================================================
  // CORDIC: phase, then phasor and angle
  // ===========================================================================
  logic                          cordic_start;
  logic                          cordic_rotate;
  logic signed [   CORDIC_W-1:0] cordic_x;
  logic signed [   CORDIC_W-1:0] cordic_y;
  logic                          cordic_done;
  logic signed [   CORDIC_W-1:0] cordic_x_out;
  logic signed [   CORDIC_W-1:0] cordic_y_out;
  logic signed [AOA_ANGLE_W-1:0] cordic_angle;
  logic        [     ROOT_W-1:0] root;
  logic signed [     SINE_W-1:0] sine_r;
  logic                          root_done;

  // The phasor's rotation starts in the clock in which the phase is given
  always_comb begin
    cordic_start  = 1'b0;
    cordic_rotate = 1'b0;
    cordic_x      = scaled_re_r;
    cordic_y      = scaled_im_r;
    if (state_r == ST_PHASE && cordic_done) begin
      cordic_start  = 1'b1;
      cordic_rotate = 1'b1;
      cordic_x      = PHASOR_LEN;
      cordic_y      = '0;
    end else if (state_r == ST_ROOT && root_done) begin
      cordic_start = 1'b1;
      cordic_x     = CORDIC_W'(root);
      cordic_y     = CORDIC_W'(sine_r);
    end
  end

  logic start_phase_r;

  mub_aoa_cordic #(
      .WIDTH(CORDIC_W)
  ) u_cordic (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_clear (i_clear),
      .i_start (cordic_start || start_phase_r),
      .i_rotate(cordic_rotate),
      .i_x     (cordic_x),
      .i_y     (cordic_y),
      .i_angle (cordic_angle),
      .o_done  (cordic_done),
      .o_x     (cordic_x_out),
      .o_y     (cordic_y_out),
      .o_angle (cordic_angle)
  );

  // ===========================================================================
  // Calibrated phase, sine and cosine
  // ===========================================================================
  logic signed [    AOA_ANGLE_W-1:0] pdoa_r;
  logic signed [   SPACE_PART_W-1:0] space_lo_r;
  logic signed [   SPACE_PART_W-1:0] space_hi_r;
  logic                              clip_r;
  logic        [      2*SQ_HI_W-1:0] sq_hh_r;
  logic        [SQ_HI_W+SQ_LO_W-1:0] sq_hl_r;
  logic        [      2*SQ_LO_W-1:0] sq_ll_r;
  logic signed [    AOA_ANGLE_W-1:0] phasor_x_r;
  logic signed [    AOA_ANGLE_W-1:0] phasor_y_r;

  logic signed [        SPACE_W-1:0] space;
  logic signed [        SPACE_W-1:0] sine_wide;
  logic        [         SINE_W-2:0] sine_mag;
  logic        [          RAD_W-1:0] square;

  always_comb begin
    space     = (SPACE_W'(space_hi_r) <<< SPACING_HALF_W) + SPACE_W'(space_lo_r)
              + (SPACE_W'(1) <<< (SINE_SHIFT - 1));
    sine_wide = space >>> SINE_SHIFT;
    sine_mag = (SINE_W - 1)'(sine_r[SINE_W-1] ? -sine_r : sine_r);
    square    = (RAD_W'(sq_hh_r) << (2 * SQ_LO_W)) + (RAD_W'(sq_hl_r) << (SQ_LO_W + 1))
              + RAD_W'(sq_ll_r);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pdoa_r     <= '0;
      space_lo_r <= '0;
      space_hi_r <= '0;
      sine_r     <= '0;
      clip_r     <= 1'b0;
      sq_hh_r    <= '0;
      sq_hl_r    <= '0;
      sq_ll_r    <= '0;
      phasor_x_r <= '0;
      phasor_y_r <= '0;
    end else begin
      if (state_r == ST_PHASE && cordic_done) begin
        pdoa_r <= cordic_angle - phase_r;
      end

      if (state_r == ST_SPACE) begin
        space_lo_r <= SPACE_PART_W'(pdoa_r) * SPACE_PART_W'({1'b0, spacing_r[SPACING_HALF_W-1:0]});
        space_hi_r <= SPACE_PART_W'(pdoa_r) * SPACE_PART_W'({1'b0, spacing_r[AOA_MAG_W-1:SPACING_HALF_W]});
      end

      if (state_r == ST_ROUND) begin
        if (sine_wide > SPACE_W'(SINE_MAX)) begin
          sine_r <= SINE_W'(SINE_MAX);
          clip_r <= 1'b1;
        end else if (sine_wide < -SPACE_W'(SINE_MAX)) begin
          sine_r <= -SINE_W'(SINE_MAX);
          clip_r <= 1'b1;
        end else begin
          sine_r <= SINE_W'(sine_wide);
          clip_r <= 1'b0;
        end
      end

      if (state_r == ST_SQUARE) begin
        sq_hh_r <= (2 * SQ_HI_W)'(sine_mag[SINE_W-2-:SQ_HI_W])
                 * (2 * SQ_HI_W)'(sine_mag[SINE_W-2-:SQ_HI_W]);
        sq_hl_r <= (SQ_HI_W + SQ_LO_W)'(sine_mag[SINE_W-2-:SQ_HI_W])
                 * (SQ_HI_W + SQ_LO_W)'(sine_mag[SQ_LO_W-1:0]);
        sq_ll_r <= (2 * SQ_LO_W)'(sine_mag[SQ_LO_W-1:0]) * (2 * SQ_LO_W)'(sine_mag[SQ_LO_W-1:0]);
      end

      if (state_r == ST_ROOT && cordic_done) begin
        phasor_x_r <= AOA_ANGLE_W'(cordic_x_out);
        phasor_y_r <= AOA_ANGLE_W'(cordic_y_out);
      end
    end
  end

  mub_aoa_sqrt #(
      .RAD_W (RAD_W),
      .ROOT_W(ROOT_W)
  ) u_sqrt (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(i_clear),
      .i_start(state_r == ST_RADICAND),
      .i_rad  (RAD_ONE - square),
      .o_done (root_done),
      .o_root (root)
  );

  // ===========================================================================
  // Magnitudes
  // ===========================================================================
  logic [AOA_MAG_W-1:0] mag0_r;
  logic [AOA_MAG_W-1:0] mag1_r;

  function automatic logic [AOA_MAG_W-1:0] magnitude(input cplx22_t value);
    logic [RAIL_W-1:0] rail_re;
    logic [RAIL_W-1:0] rail_im;
    logic [RAIL_W-1:0] rail_max;
    logic [RAIL_W-1:0] rail_min;
    logic [   M_W-1:0] estimate;
    rail_re  = RAIL_W'(value.re[STS_ACC_W-1] ? -value.re : value.re);
    rail_im  = RAIL_W'(value.im[STS_ACC_W-1] ? -value.im : value.im);
    rail_max = (rail_re > rail_im) ? rail_re : rail_im;
    rail_min = (rail_re > rail_im) ? rail_im : rail_re;
    estimate = M_W'(rail_max) + M_W'(((M_W + 1)'(rail_min) + (M_W + 1)'({rail_min, 1'b0})) >> 3);
    return AOA_MAG_W'(estimate >> MAG_SHIFT);
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mag0_r <= '0;
      mag1_r <= '0;
    end else if (state_r == ST_SUM) begin
      mag0_r <= magnitude(port0_r);
      mag1_r <= magnitude(port1_r);
    end
  end

  // ===========================================================================
  // Sequence
  // ===========================================================================
  logic done_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      state_r       <= ST_IDLE;
      step_r        <= '0;
      start_phase_r <= 1'b0;
      done_r        <= 1'b0;
    end else begin
      start_phase_r <= 1'b0;
      done_r        <= 1'b0;
      case (state_r)
        ST_IDLE: begin
          step_r <= '0;
          if (i_start) state_r <= ST_MUL;
        end
        ST_MUL: begin
          step_r <= step_r + STEP_W'(1);
          if (step_r == STEP_W'(MUL_STEPS - 1)) state_r <= ST_SUM;
        end
        ST_SUM:      state_r <= ST_ABS;
        ST_ABS:      state_r <= ST_SCALE;
        ST_SCALE:    state_r <= ST_SHIFT;
        ST_SHIFT: begin
          start_phase_r <= 1'b1;
          state_r       <= ST_PHASE;
        end
        ST_PHASE:    if (cordic_done) state_r <= ST_SPACE;
        ST_SPACE:    state_r <= ST_ROUND;
        ST_ROUND:    state_r <= ST_SQUARE;
        ST_SQUARE:   state_r <= ST_RADICAND;
        ST_RADICAND: state_r <= ST_ROOT;
        ST_ROOT:     if (root_done) state_r <= ST_ANGLE;
        ST_ANGLE: begin
          if (cordic_done) begin
            done_r  <= 1'b1;
            state_r <= ST_IDLE;
          end
        end
        default:     state_r <= ST_IDLE;
      endcase
    end
  end

  assign o_done     = done_r;
  assign o_pdoa     = pdoa_r;
  assign o_angle    = cordic_angle;
  assign o_clip     = clip_r;
  assign o_mag0     = mag0_r;
  assign o_mag1     = mag1_r;
  assign o_phasor_x = phasor_x_r;
  assign o_phasor_y = phasor_y_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  no_restart_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start && !i_clear |-> state_r == ST_IDLE);

  scaled_fits_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r == ST_SHIFT |=> scaled_re_r >= -(CORDIC_W'(1) <<< SCALE_BITS)
                            && scaled_re_r < (CORDIC_W'(1) <<< SCALE_BITS)
                            && scaled_im_r >= -(CORDIC_W'(1) <<< SCALE_BITS)
                            && scaled_im_r < (CORDIC_W'(1) <<< SCALE_BITS));

  phasor_fits_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r == ST_ROOT && cordic_done |-> cordic_x_out == CORDIC_W'(AOA_ANGLE_W'(cordic_x_out))
                                          && cordic_y_out == CORDIC_W'(AOA_ANGLE_W'(cordic_y_out)));

  root_before_phasor_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r == ST_ROOT && root_done |-> !u_cordic.busy_r);

endmodule
