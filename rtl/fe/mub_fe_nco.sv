// =============================================================================
// mub_fe_nco.sv : NCO derotation of three lanes
// =============================================================================

module mub_fe_nco
  import mub_pkg::*;
(
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic                     i_load,
    input  logic signed [FREQ_W-1:0] i_freq,
    input  cplx8_t      [ LANES-1:0] i_smp,
    output cplx8_t      [ LANES-1:0] o_smp
);

  localparam int ROM_W = 11;
  localparam int COEF_W = ROM_W + 1;
  localparam int PROD_W = FE_W + COEF_W;
  localparam int SUM_W = PROD_W + 1;
  localparam int FE_MAX = 2 ** (FE_W - 1) - 1;

  // ===========================================================================
  // Phase accumulator
  // ===========================================================================
  // A new word is held one clock while its multiples are formed, then all
  // three lanes change together, so the phase stays continuous.
  logic signed [PHASE_W-1:0] load_freq_r;
  logic                      load_pend_r;
  logic signed [PHASE_W-1:0] freq1_r;
  logic signed [PHASE_W-1:0] freq2_r;
  logic signed [PHASE_W-1:0] freq3_r;
  logic        [PHASE_W-1:0] base_r;
  logic        [PHASE_W-1:0] phase_p1    [LANES];
  cplx8_t      [  LANES-1:0] smp_p1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      load_freq_r <= '0;
      load_pend_r <= 1'b0;
      freq1_r     <= '0;
      freq2_r     <= '0;
      freq3_r     <= '0;
      base_r      <= '0;
    end else begin
      load_pend_r <= i_load;
      if (i_load) begin
        load_freq_r <= PHASE_W'(i_freq);
      end
      if (load_pend_r) begin
        freq1_r <= load_freq_r;
        freq2_r <= load_freq_r <<< 1;
        freq3_r <= load_freq_r + (load_freq_r <<< 1);
      end
      base_r <= base_r + freq3_r;
    end
  end

  always_ff @(posedge i_clk) begin
    phase_p1[0] <= base_r;
    phase_p1[1] <= base_r + freq1_r;
    phase_p1[2] <= base_r + freq2_r;
    smp_p1      <= i_smp;
  end

  // ===========================================================================
  // Quarter-wave table
  // ===========================================================================
  logic signed [COEF_W-1:0] cos_p2 [LANES];
  logic signed [COEF_W-1:0] sin_p2 [LANES];
  cplx8_t      [ LANES-1:0] smp_p2;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_table
    logic [      1:0] quadrant;
    logic [      7:0] addr;
    logic [ROM_W-1:0] sin_part;
    logic [ROM_W-1:0] cos_part;

    assign quadrant = phase_p1[lane][PHASE_W-1-:2];
    assign addr     = phase_p1[lane][PHASE_W-3-:8];

    mub_fe_sin_rom u_sin (
        .i_addr (addr),
        .o_value(sin_part)
    );

    mub_fe_sin_rom u_cos (
        .i_addr (~addr),
        .o_value(cos_part)
    );

    always_ff @(posedge i_clk) begin
      case (quadrant)
        2'd0: begin
          sin_p2[lane] <= COEF_W'(sin_part);
          cos_p2[lane] <= COEF_W'(cos_part);
        end
        2'd1: begin
          sin_p2[lane] <= COEF_W'(cos_part);
          cos_p2[lane] <= -COEF_W'(sin_part);
        end
        2'd2: begin
          sin_p2[lane] <= -COEF_W'(sin_part);
          cos_p2[lane] <= -COEF_W'(cos_part);
        end
        default: begin
          sin_p2[lane] <= -COEF_W'(cos_part);
          cos_p2[lane] <= COEF_W'(sin_part);
        end
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    smp_p2 <= smp_p1;
  end

  // ===========================================================================
  // Rotation by the conjugate phase
  // ===========================================================================
  logic signed [PROD_W-1:0] prod_p3[LANES] [4];
  logic signed [ SUM_W-1:0] re_p4  [LANES];
  logic signed [ SUM_W-1:0] im_p4  [LANES];

  function automatic logic signed [FE_W-1:0] round_sat(logic signed [SUM_W-1:0] value);
    logic signed [SUM_W-1:0] rounded;
    rounded = (value + SUM_W'(2 ** (ROM_W - 1))) >>> ROM_W;
    if (rounded > SUM_W'(FE_MAX)) begin
      return FE_W'(FE_MAX);
    end else if (rounded < -SUM_W'(FE_MAX)) begin
      return FE_W'(-FE_MAX);
    end
    return FE_W'(rounded);
  endfunction

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      prod_p3[lane][0] <= smp_p2[lane].re * cos_p2[lane];
      prod_p3[lane][1] <= smp_p2[lane].im * sin_p2[lane];
      prod_p3[lane][2] <= smp_p2[lane].im * cos_p2[lane];
      prod_p3[lane][3] <= smp_p2[lane].re * sin_p2[lane];

      re_p4[lane] <= SUM_W'(prod_p3[lane][0]) + SUM_W'(prod_p3[lane][1]);
      im_p4[lane] <= SUM_W'(prod_p3[lane][2]) - SUM_W'(prod_p3[lane][3]);

      o_smp[lane].re <= round_sat(re_p4[lane]);
      o_smp[lane].im <= round_sat(im_p4[lane]);
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
  lanes_switch_together_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) load_pend_r |=> (freq1_r == $past(
      load_freq_r
  )) && (freq2_r == $past(
      load_freq_r
  ) <<< 1));

endmodule
