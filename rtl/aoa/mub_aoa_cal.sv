// =============================================================================
// mub_aoa_cal.sv : phase calibration run
// =============================================================================

module mub_aoa_cal
  import mub_pkg::*;
(
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  logic                           i_start,
    input  logic                           i_load,
    input  logic         [AOA_LOG2N_W-1:0] i_log2n,
    input  logic                           i_count,
    input  logic signed  [AOA_ANGLE_W-1:0] i_phasor_x,
    input  logic signed  [AOA_ANGLE_W-1:0] i_phasor_y,
    output mub_aoa_cal_s                   o_cal
);

  // Clocks from the result that completes a run to o_cal.done
  localparam int LATENCY = 21;

  localparam int LOG2N_MAX = 8;
  localparam int COUNT_W = LOG2N_MAX + 1;
  localparam int SUM_W = 26;
  localparam int CORDIC_W = 33;

  // COHERENCE = min(255, floor(X C / 2^(n + 30))), C = round(2^24 / G^2).
  // X is at most 2^(n + 14) G^2 |mean phasor| < 2^24, split in two halves.
  localparam int X_W = 24;
  localparam int X_HALF_W = 12;
  localparam int C_W = 23;
  localparam logic [C_W-1:0] COHERENCE_C = 23'd6186701;
  localparam int PART_W = X_HALF_W + C_W;
  localparam int PROD_W = X_W + C_W;
  localparam int COHERENCE_SHIFT = 30;
  localparam int COHERENCE_W = 8;
  localparam int COHERENCE_MAX = 255;

  // ===========================================================================
  // Run and sums
  // ===========================================================================
  logic                          busy_r;
  logic                          counting_r;
  logic        [AOA_LOG2N_W-1:0] log2n_r;
  logic                          load_r;
  logic        [    COUNT_W-1:0] count_r;
  logic signed [      SUM_W-1:0] sum_re_r;
  logic signed [      SUM_W-1:0] sum_im_r;
  logic                          finish_r;
  logic        [    COUNT_W-1:0] count_nxt;
  logic                          add;

  assign add       = i_count && counting_r && !i_start;
  assign count_nxt = count_r + COUNT_W'(1);

  // A run started again drops its sums, its count and a completion in flight
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      counting_r <= 1'b0;
      log2n_r    <= '0;
      load_r     <= 1'b0;
      count_r    <= '0;
      sum_re_r   <= '0;
      sum_im_r   <= '0;
      finish_r   <= 1'b0;
    end else begin
      finish_r <= 1'b0;
      if (i_start) begin
        counting_r <= 1'b1;
        log2n_r    <= (i_log2n > AOA_LOG2N_W'(LOG2N_MAX)) ? AOA_LOG2N_W'(LOG2N_MAX) : i_log2n;
        load_r     <= i_load;
        count_r    <= '0;
        sum_re_r   <= '0;
        sum_im_r   <= '0;
      end else if (add) begin
        count_r  <= count_nxt;
        sum_re_r <= sum_re_r + SUM_W'(i_phasor_x);
        sum_im_r <= sum_im_r + SUM_W'(i_phasor_y);
        if (count_nxt == COUNT_W'(1) << log2n_r) begin
          counting_r <= 1'b0;
          finish_r   <= 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Mean and coherence
  // ===========================================================================
  logic                          cordic_done;
  // The mean's final y is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [   CORDIC_W-1:0] cordic_x;
  logic signed [   CORDIC_W-1:0] cordic_y;
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed [AOA_ANGLE_W-1:0] cordic_angle;

  mub_aoa_cordic #(
      .WIDTH(CORDIC_W)
  ) u_cordic (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_clear (i_start),
      .i_start (finish_r && !i_start),
      .i_rotate(1'b0),
      .i_x     (CORDIC_W'(sum_re_r)),
      .i_y     (CORDIC_W'(sum_im_r)),
      .i_angle ('0),
      .o_done  (cordic_done),
      .o_x     (cordic_x),
      .o_y     (cordic_y),
      .o_angle (cordic_angle)
  );

  logic                          part_valid_r;
  logic        [     PART_W-1:0] part_hi_r;
  logic        [     PART_W-1:0] part_lo_r;
  logic                          prod_valid_r;
  logic        [     PROD_W-1:0] prod_r;
  logic                          done_r;
  logic signed [AOA_ANGLE_W-1:0] mean_r;
  logic        [COHERENCE_W-1:0] coherence_r;
  logic        [     PROD_W-1:0] ratio;

  assign ratio = prod_r >> (COHERENCE_SHIFT + int'(log2n_r));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      part_valid_r <= 1'b0;
      prod_valid_r <= 1'b0;
      done_r       <= 1'b0;
    end else begin
      part_valid_r <= cordic_done;
      prod_valid_r <= part_valid_r;
      done_r       <= prod_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      part_hi_r   <= '0;
      part_lo_r   <= '0;
      prod_r      <= '0;
      mean_r      <= '0;
      coherence_r <= '0;
    end else begin
      if (cordic_done) begin
        mean_r    <= cordic_angle;
        part_hi_r <= PART_W'(cordic_x[X_W-1:X_HALF_W]) * PART_W'(COHERENCE_C);
        part_lo_r <= PART_W'(cordic_x[X_HALF_W-1:0]) * PART_W'(COHERENCE_C);
      end
      if (part_valid_r) prod_r <= (PROD_W'(part_hi_r) << X_HALF_W) + PROD_W'(part_lo_r);
      if (prod_valid_r) begin
        coherence_r <= (ratio > PROD_W'(COHERENCE_MAX)) ? COHERENCE_W'(COHERENCE_MAX)
                                                         : COHERENCE_W'(ratio);
      end
    end
  end

  // busy falls at the end of the done clock, unless a new run starts in it
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= 1'b0;
    end else if (i_start) begin
      busy_r <= 1'b1;
    end else if (done_r) begin
      busy_r <= 1'b0;
    end
  end

  always_comb begin
    o_cal.busy      = busy_r;
    o_cal.done      = done_r && !i_start;
    o_cal.load      = done_r && !i_start && load_r;
    o_cal.mean      = mean_r;
    o_cal.coherence = coherence_r;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  // Clocks since the result that completed the count, and whether its
  // completion is still due
  int   since_r;
  logic due_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      since_r <= 0;
      due_r   <= 1'b0;
    end else begin
      if (add && count_nxt == COUNT_W'(1) << log2n_r) since_r <= 0;
      else if (since_r < LATENCY + 1) since_r <= since_r + 1;

      if (i_start) due_r <= 1'b0;
      else if (add && count_nxt == COUNT_W'(1) << log2n_r) due_r <= 1'b1;
      else if (done_r) due_r <= 1'b0;
    end
  end

  done_in_time_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    due_r && since_r == LATENCY - 1 && !i_start |-> o_cal.done);

  done_not_early_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_cal.done |-> due_r && since_r == LATENCY - 1);

  mean_x_fits_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    cordic_done |-> cordic_x >= 0 && cordic_x < (CORDIC_W'(1) <<< X_W));

  count_inside_run_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) counting_r |-> busy_r);

  done_inside_run_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) done_r |-> busy_r && !counting_r);
`endif

endmodule
