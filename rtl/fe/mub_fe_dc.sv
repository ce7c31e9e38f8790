// =============================================================================
// mub_fe_dc.sv : leaky-mean DC removal per rail
// =============================================================================

module mub_fe_dc
  import mub_pkg::*;
(
    input  logic                               i_clk,
    input  logic                               i_rst_n,
    input  logic                               i_hold,
    input  logic        [LANES-1:0][ADC_W-1:0] i_adc,
    output logic signed [LANES-1:0][ FE_W-1:0] o_smp
);

  // Time constant of 2^DC_LOG2 / 3 clocks, about 1,024 samples
  localparam int DC_LOG2 = 10;
  localparam int SUM_W = FE_W + 2;
  localparam int ACC_W = SUM_W + DC_LOG2 + 1;
  localparam int FE_MAX = 2 ** (FE_W - 1) - 1;

  // ===========================================================================
  // Estimate loop
  // ===========================================================================
  // The loop carries three registers, which is stable because its gain per
  // clock is only 3 / 2^DC_LOG2.
  logic signed [SUM_W-1:0] sum4_r;
  logic signed [SUM_W-1:0] dc_r;
  logic signed [SUM_W-1:0] dc3_r;
  logic signed [SUM_W-1:0] err_r;
  logic signed [ACC_W-1:0] acc_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sum4_r <= '0;
      dc_r   <= '0;
      dc3_r  <= '0;
      err_r  <= '0;
      acc_r  <= '0;
    end else begin
      sum4_r <= (SUM_W'(signed'(i_adc[0])) + SUM_W'(signed'(i_adc[1]))
                 + SUM_W'(signed'(i_adc[2]))) <<< 2;
      dc_r <= SUM_W'((acc_r + ACC_W'(2 ** (DC_LOG2 - 1))) >>> DC_LOG2);
      dc3_r <= dc_r + (dc_r <<< 1);
      err_r <= sum4_r - dc3_r;
      if (!i_hold) begin
        acc_r <= acc_r + ACC_W'(err_r);
      end
    end
  end

  // ===========================================================================
  // Subtraction at four times the ADC scale
  // ===========================================================================
  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      logic signed [SUM_W-1:0] value;
      value = (SUM_W'(signed'(i_adc[lane])) <<< 2) - dc_r;
      if (value > SUM_W'(FE_MAX)) begin
        o_smp[lane] <= FE_W'(FE_MAX);
      end else if (value < -SUM_W'(FE_MAX)) begin
        o_smp[lane] <= FE_W'(-FE_MAX);
      end else begin
        o_smp[lane] <= FE_W'(value);
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
  hold_freezes_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_hold |=> acc_r == $past(acc_r));

endmodule
