// =============================================================================
// mub_fe.sv : receive front end with DC removal, AGC and NCO
// =============================================================================

module mub_fe
  import mub_pkg::*;
(
    input  logic                                i_clk,
    input  logic                                i_rst_n,
    input  logic        [TIME_W-1:0]            i_time,
    // Frame settings, commands and the timeline act through acquisition's holds
    /* verilator lint_off UNUSEDSIGNAL */
    input  mub_cfg_s                            i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  mub_live_s                           i_live,
    /* verilator lint_off UNUSEDSIGNAL */
    input  mub_rx_cmd_s                         i_rx_cmd,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        [ LANES-1:0][ADC_W-1:0] i_adc_re,
    input  logic        [ LANES-1:0][ADC_W-1:0] i_adc_im,
    input  mub_fectl_s                          i_fectl,
    /* verilator lint_off UNUSEDSIGNAL */
    input  mub_tl_s                             i_tl,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic        [GAIN_W-1:0]            o_gain,
    output mub_smp_s                            o_smp
);

  // Input register, DC removal and five NCO stages
  localparam int LATENCY = 7;

  // ===========================================================================
  // Input register
  // ===========================================================================
  logic [LANES-1:0][ADC_W-1:0] adc_re_r;
  logic [LANES-1:0][ADC_W-1:0] adc_im_r;

  always_ff @(posedge i_clk) begin
    adc_re_r <= i_adc_re;
    adc_im_r <= i_adc_im;
  end

  // ===========================================================================
  // DC removal, held while acquisition holds it
  // ===========================================================================
  logic signed [LANES-1:0][FE_W-1:0] dc_re;
  logic signed [LANES-1:0][FE_W-1:0] dc_im;
  cplx8_t      [LANES-1:0]           dc_smp;
  cplx8_t      [LANES-1:0]           nco_smp;

  mub_fe_dc u_dc_re (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_hold (i_fectl.hold_dc),
      .i_adc  (adc_re_r),
      .o_smp  (dc_re)
  );

  mub_fe_dc u_dc_im (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_hold (i_fectl.hold_dc),
      .i_adc  (adc_im_r),
      .o_smp  (dc_im)
  );

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      dc_smp[lane].re = dc_re[lane];
      dc_smp[lane].im = dc_im[lane];
    end
  end

  // ===========================================================================
  // NCO
  // ===========================================================================
  mub_fe_nco u_nco (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_load (i_fectl.nco_load),
      .i_freq (i_fectl.nco_freq),
      .i_smp  (dc_smp),
      .o_smp  (nco_smp)
  );

  // ===========================================================================
  // AGC
  // ===========================================================================
  mub_fe_agc u_agc (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_live  (i_live),
      .i_hold  (i_fectl.hold_agc),
      .i_adc_re(adc_re_r),
      .i_adc_im(adc_im_r),
      .o_gain  (o_gain)
  );

  // ===========================================================================
  // Sample index and valid
  // ===========================================================================
  logic [SIDX_W-1:0] idx_r[LATENCY];
  logic [LATENCY-1:0] valid_r;

  always_ff @(posedge i_clk) begin
    idx_r[0] <= i_time[TIME_W-1:TIME_W-SIDX_W];
    for (int i = 1; i < LATENCY; i++) begin
      idx_r[i] <= idx_r[i-1];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[LATENCY-2:0], 1'b1};
    end
  end

  assign o_smp.valid = valid_r[LATENCY-1];
  assign o_smp.idx   = idx_r[LATENCY-1];
  assign o_smp.s     = nco_smp;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  time_step_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_time[TIME_W-SIDX_W-1:0] == '0);

endmodule
