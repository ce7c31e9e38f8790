// =============================================================================
// mub_cir_mag.sv : pipelined magnitude estimate of a bin
// =============================================================================

module mub_cir_mag
  import mub_pkg::*;
(
    input  logic                i_clk,
    input  cplx24_t             i_value,
    output logic    [MAG_W-1:0] o_mag
);

  // max(hi, 7/8 hi + 1/2 lo) stays within 3 % of the true magnitude
  logic [MAG_W-1:0] abs_re_r;
  logic [MAG_W-1:0] abs_im_r;
  logic [MAG_W-1:0] hi_r;
  logic [MAG_W-1:0] lo_r;
  logic [MAG_W-1:0] hi2_r;
  logic [MAG_W-1:0] seven_r;
  logic [MAG_W-1:0] half_r;
  logic [MAG_W-1:0] hi3_r;
  logic [MAG_W-1:0] sum_r;

  always_ff @(posedge i_clk) begin
    abs_re_r <= i_value.re[CIR_W-1] ? -MAG_W'(i_value.re) : MAG_W'(i_value.re);
    abs_im_r <= i_value.im[CIR_W-1] ? -MAG_W'(i_value.im) : MAG_W'(i_value.im);

    if (abs_re_r >= abs_im_r) begin
      hi_r <= abs_re_r;
      lo_r <= abs_im_r;
    end else begin
      hi_r <= abs_im_r;
      lo_r <= abs_re_r;
    end

    hi2_r   <= hi_r;
    seven_r <= hi_r - (hi_r >> 3);
    half_r  <= lo_r >> 1;

    hi3_r   <= hi2_r;
    sum_r   <= seven_r + half_r;

    o_mag   <= (sum_r > hi3_r) ? sum_r : hi3_r;
  end

endmodule
