// =============================================================================
// mub_acq_metric.sv : detection metric, received energy and threshold
// =============================================================================

module mub_acq_metric
  import mub_pkg::*;
  import mub_acq_pkg::*;
(
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    input  logic    [      15:0] i_det_threshold,
    input  cplx8_t  [ LANES-1:0] i_smp,
    input  logic    [SIDX_W-1:0] i_idx,
    input  half_t   [ LANES-1:0] i_h1,
    input  half_t   [ LANES-1:0] i_h2,
    output metric_s              o_metric,
    output logic                 o_thr_valid
);

  localparam int HALVES_W = 4 * HALF_W;

  // ===========================================================================
  // Half correlations of the a segment, 1,024 samples back
  // ===========================================================================
  logic [LANES*HALVES_W-1:0] halves_now;
  logic [LANES*HALVES_W-1:0] halves_old;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      halves_now[lane*HALVES_W+:HALVES_W] = {i_h1[lane], i_h2[lane]};
    end
  end

  mub_acq_lane_delay #(
      .SAMPLES(B_DELAY),
      .WIDTH  (HALVES_W),
      .USE_RAM(1'b1)
  ) u_b_delay (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_data (halves_now),
      .o_data (halves_old)
  );

  // ===========================================================================
  // Full correlations
  // ===========================================================================
  pair_vals_s [ LANES-1:0] vals_s1;
  logic       [SIDX_W-1:0] idx_s1;

  always_ff @(posedge i_clk) begin
    idx_s1 <= i_idx - SIDX_W'(B_DELAY);
    for (int lane = 0; lane < LANES; lane++) begin
      half_t h1a;
      half_t h2a;
      {h1a, h2a} = halves_old[lane*HALVES_W+:HALVES_W];
      vals_s1[lane].h1a   <= h1a;
      vals_s1[lane].h2a   <= h2a;
      vals_s1[lane].h1b   <= i_h1[lane];
      vals_s1[lane].h2b   <= i_h2[lane];
      vals_s1[lane].ca.re <= h1a.re + h2a.re;
      vals_s1[lane].ca.im <= h1a.im + h2a.im;
      vals_s1[lane].cb.re <= i_h1[lane].re - i_h2[lane].re;
      vals_s1[lane].cb.im <= i_h1[lane].im - i_h2[lane].im;
    end
  end

  // ===========================================================================
  // Squares, magnitudes and metric
  // ===========================================================================
  logic       [   MAG2_W-1:0] sq_s2     [LANES] [4];
  logic       [   MAG2_W-1:0] mag_a_s3  [LANES];
  logic       [   MAG2_W-1:0] mag_b_s3  [LANES];
  logic       [ METRIC_W-1:0] metric_s4 [LANES];
  logic       [METRIC3_W-1:0] metric3_s5[LANES];
  logic       [    WIN_W-1:0] win_s5    [LANES];
  pair_vals_s [    LANES-1:0] vals_s2;
  pair_vals_s [    LANES-1:0] vals_s3;
  pair_vals_s [    LANES-1:0] vals_s4;
  pair_vals_s [    LANES-1:0] vals_s5;
  logic       [   SIDX_W-1:0] idx_s2;
  logic       [   SIDX_W-1:0] idx_s3;
  logic       [   SIDX_W-1:0] idx_s4;
  logic       [   SIDX_W-1:0] idx_s5;

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      sq_s2[lane][0]   <= vals_s1[lane].ca.re * vals_s1[lane].ca.re;
      sq_s2[lane][1]   <= vals_s1[lane].ca.im * vals_s1[lane].ca.im;
      sq_s2[lane][2]   <= vals_s1[lane].cb.re * vals_s1[lane].cb.re;
      sq_s2[lane][3]   <= vals_s1[lane].cb.im * vals_s1[lane].cb.im;

      mag_a_s3[lane]   <= sq_s2[lane][0] + sq_s2[lane][1];
      mag_b_s3[lane]   <= sq_s2[lane][2] + sq_s2[lane][3];

      metric_s4[lane]  <= METRIC_W'(mag_a_s3[lane]) + METRIC_W'(mag_b_s3[lane]);

      metric3_s5[lane] <= METRIC3_W'(metric_s4[lane]) + METRIC3_W'({metric_s4[lane], 1'b0});
      win_s5[lane]     <= metric_s4[lane][WIN_SHIFT+:WIN_W];
    end
    vals_s2 <= vals_s1;
    vals_s3 <= vals_s2;
    vals_s4 <= vals_s3;
    vals_s5 <= vals_s4;
    idx_s2  <= idx_s1;
    idx_s3  <= idx_s2;
    idx_s4  <= idx_s3;
    idx_s5  <= idx_s4;
  end

  // ===========================================================================
  // Received energy over 256 clocks
  // ===========================================================================
  logic [              2*FE_W-1:0] sq_e1          [LANES] [2];
  logic [                2*FE_W:0] lane_e2        [LANES];
  logic [            ENERGY_W-1:0] pair_e3;
  logic [                2*FE_W:0] last_e3;
  logic [            ENERGY_W-1:0] clock_e4;
  logic [ENERGY_W+ENERGY_LOG2-1:0] energy_acc_r;
  logic [         ENERGY_LOG2-1:0] energy_cnt_r;
  logic [                    15:0] energy_half_r;
  logic                            energy_valid_r;
  logic                            energy_seen_r;
  logic [                    31:0] thr_prod_r;
  logic [               THR_W-1:0] thr_r;
  logic                            thr_valid_r;
  logic [                     1:0] thr_wait_r;

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      sq_e1[lane][0] <= i_smp[lane].re * i_smp[lane].re;
      sq_e1[lane][1] <= i_smp[lane].im * i_smp[lane].im;
      lane_e2[lane]  <= (2 * FE_W + 1)'(sq_e1[lane][0]) + (2 * FE_W + 1)'(sq_e1[lane][1]);
    end
    pair_e3  <= ENERGY_W'(lane_e2[0]) + ENERGY_W'(lane_e2[1]);
    last_e3  <= lane_e2[2];
    clock_e4 <= pair_e3 + ENERGY_W'(last_e3);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      energy_acc_r   <= '0;
      energy_cnt_r   <= '0;
      energy_half_r  <= '0;
      energy_valid_r <= 1'b0;
      energy_seen_r  <= 1'b0;
      thr_prod_r     <= '0;
      thr_r          <= '1;
      thr_valid_r    <= 1'b0;
      thr_wait_r     <= '0;
    end else begin
      // The first window after reset holds the front end's and the energy
      // pipeline's power-up contents, so the threshold is valid from the second
      energy_cnt_r <= energy_cnt_r + 1'b1;
      if (energy_cnt_r == '1) begin
        energy_acc_r <= (ENERGY_W + ENERGY_LOG2)'(clock_e4);
        energy_half_r  <= 16'((energy_acc_r + (ENERGY_W + ENERGY_LOG2)'(clock_e4)) >> (ENERGY_LOG2 + 1));
        energy_seen_r  <= 1'b1;
        energy_valid_r <= energy_seen_r;
      end else begin
        energy_acc_r <= energy_acc_r + (ENERGY_W + ENERGY_LOG2)'(clock_e4);
      end

      // Threshold is 8 * det_threshold * (mean clock energy / 2), against 3 * metric
      thr_prod_r <= i_det_threshold * energy_half_r;
      thr_r      <= THR_W'({thr_prod_r, 3'b000});
      if (energy_valid_r && thr_wait_r != 2'd3) begin
        thr_wait_r <= thr_wait_r + 1'b1;
      end
      thr_valid_r <= (thr_wait_r == 2'd3);
    end
  end

  // ===========================================================================
  // Output
  // ===========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_metric.valid <= 1'b0;
    end else begin
      o_metric.valid <= 1'b1;
    end
    o_metric.idx <= idx_s5;
    for (int lane = 0; lane < LANES; lane++) begin
      o_metric.lane[lane].m    <= win_s5[lane];
      o_metric.lane[lane].det  <= metric3_s5[lane] > thr_r;
      o_metric.lane[lane].high <= (metric3_s5[lane] >> 2) > thr_r;
      o_metric.lane[lane].big  <= (metric3_s5[lane] >> 5) > thr_r;
      o_metric.lane[lane].v    <= vals_s5[lane];
    end
  end

  assign o_thr_valid = thr_valid_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  thr_settled_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) thr_valid_r |-> energy_valid_r);

endmodule
