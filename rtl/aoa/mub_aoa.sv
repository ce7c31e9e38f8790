// =============================================================================
// mub_aoa.sv : angle of arrival, antenna swap and calibration
// =============================================================================

module mub_aoa
  import mub_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Only the STS and AoA settings, the frame's timeline and the sample
    // index are read
    /* verilator lint_off UNUSEDSIGNAL */
    input mub_cfg_s      i_cfg,
    input mub_rx_cmd_s   i_rx_cmd,
    input mub_tl_s       i_tl,
    input mub_smp_s      i_smp,
    input mub_aoa_ctrl_s i_ctrl,
    input mub_sts_res_s  i_sts_res,
    input mub_aoa_lag_s  i_lag,
    /* verilator lint_on UNUSEDSIGNAL */

    output mub_sts_res_s o_res,
    output mub_aoa_res_s o_aoa,
    output mub_aoa_cal_s o_cal,
    output logic         o_ant_swap,
    output logic         o_ant_swap_nxt
);

  // Clocks from i_sts_res.valid to o_res.valid in an AoA frame
  localparam int LATENCY = 69;

  // Swap points: x_s - 512 with x_s = sfd_idx + 1024 + 5120 s
  localparam int SWAP_LEAD = 512;
  localparam int SWAP_FIRST_SEG2 = STS_GAP_SAMPLES - SWAP_LEAD;
  localparam int SWAP_FIRST_SEG4 = STS_GAP_SAMPLES + STS_SEG_SAMPLES - SWAP_LEAD;
  localparam int SWAP_STEP_SEG2 = STS_SEG_SAMPLES;
  localparam int SWAP_STEP_SEG4 = 2 * STS_SEG_SAMPLES;
  localparam int SWAPS = 2;
  localparam int SWAPS_W = 2;

  localparam logic [1:0] SEG_ONE = 2'd0;
  localparam logic [1:0] SEG_TWO = 2'd1;

  // ===========================================================================
  // Frame control
  // ===========================================================================
  // A frame is dropped at an abort and at the start of the next one
  logic       clear;
  logic       frame_r;
  logic       sfd_seen_r;
  logic [1:0] seg_r;
  logic       sfd_start;

  assign clear     = i_rx_cmd.abort || i_tl.abort || i_tl.frame_start;
  assign sfd_start = i_tl.sfd && frame_r && !sfd_seen_r && !clear;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      frame_r    <= 1'b0;
      sfd_seen_r <= 1'b0;
      seg_r      <= '0;
    end else begin
      if (i_tl.frame_start) begin
        frame_r <= i_cfg.sts_mode && i_cfg.aoa_mode && !i_rx_cmd.abort;
        seg_r   <= i_cfg.sts_seg;
      end else if (clear) begin
        frame_r <= 1'b0;
      end

      if (clear) begin
        sfd_seen_r <= 1'b0;
      end else if (sfd_start) begin
        sfd_seen_r <= 1'b1;
      end
    end
  end

  // ===========================================================================
  // Antenna swap
  // ===========================================================================
  logic               swap_r;
  logic               swap_nxt;
  logic [SWAPS_W-1:0] swaps_left_r;
  logic [ SIDX_W-1:0] swap_idx_r;
  logic [ SIDX_W-1:0] swap_step_r;
  logic [ SIDX_W-1:0] swap_ahead;
  logic               swap_hit;

  // The swap sample is in this clock when it lies 0 to 2 samples past lane 0
  assign swap_ahead = swap_idx_r - i_smp.idx;
  assign swap_hit   = i_smp.valid && (swaps_left_r != '0) && (swap_ahead < SIDX_W'(LANES));

  // The host loads the antenna pin flop from the next swap value
  always_comb begin
    swap_nxt = swap_r;
    if (clear) swap_nxt = 1'b0;
    else if (!sfd_start && swap_hit) swap_nxt = !swap_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) swap_r <= 1'b0;
    else swap_r <= swap_nxt;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      swaps_left_r <= '0;
      swap_idx_r   <= '0;
      swap_step_r  <= '0;
    end else if (clear) begin
      swaps_left_r <= '0;
    end else if (sfd_start) begin
      if (seg_r == SEG_TWO) begin
        swaps_left_r <= SWAPS_W'(SWAPS);
        swap_idx_r   <= i_tl.sfd_idx + SIDX_W'(SWAP_FIRST_SEG2);
        swap_step_r  <= SIDX_W'(SWAP_STEP_SEG2);
      end else if (seg_r != SEG_ONE) begin
        swaps_left_r <= SWAPS_W'(SWAPS);
        swap_idx_r   <= i_tl.sfd_idx + SIDX_W'(SWAP_FIRST_SEG4);
        swap_step_r  <= SIDX_W'(SWAP_STEP_SEG4);
      end
    end else if (swap_hit) begin
      swaps_left_r <= swaps_left_r - SWAPS_W'(1);
      swap_idx_r   <= swap_idx_r + swap_step_r;
    end
  end

  assign o_ant_swap     = swap_r;
  assign o_ant_swap_nxt = swap_nxt;

  // ===========================================================================
  // Phase and angle
  // ===========================================================================
  logic                           run;
  logic                           pending_r;
  mub_sts_res_s                   res_r;
  logic                           invalid_r;
  logic                           phase_done;
  logic signed  [AOA_ANGLE_W-1:0] pdoa;
  logic signed  [AOA_ANGLE_W-1:0] angle;
  logic                           clip;
  logic         [  AOA_MAG_W-1:0] mag0;
  logic         [  AOA_MAG_W-1:0] mag1;
  logic signed  [AOA_ANGLE_W-1:0] phasor_x;
  logic signed  [AOA_ANGLE_W-1:0] phasor_y;

  assign run = i_sts_res.valid && frame_r && !clear;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r <= 1'b0;
      res_r     <= '0;
      invalid_r <= 1'b0;
    end else begin
      if (clear || phase_done) pending_r <= 1'b0;
      if (run) begin
        pending_r <= 1'b1;
        res_r     <= i_sts_res;
        invalid_r <= (seg_r == SEG_ONE) || i_sts_res.fail || !i_lag.other_ok;
      end
    end
  end

  mub_aoa_phase u_phase (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_clear   (clear),
      .i_start   (run),
      .i_port0   (i_lag.port0),
      .i_port1   (i_lag.port1),
      .i_phase   (i_ctrl.cal_phase),
      .i_spacing (i_ctrl.spacing),
      .o_done    (phase_done),
      .o_pdoa    (pdoa),
      .o_angle   (angle),
      .o_clip    (clip),
      .o_mag0    (mag0),
      .o_mag1    (mag1),
      .o_phasor_x(phasor_x),
      .o_phasor_y(phasor_y)
  );

  // ===========================================================================
  // Result
  // ===========================================================================
  // An AoA frame holds its STS result until the angle is known; any other
  // frame's result passes in its own clock
  logic result;

  assign result = phase_done && pending_r && !clear;

  always_comb begin
    o_aoa = '0;
    if (!frame_r) begin
      o_res = i_sts_res;
    end else begin
      o_res       = res_r;
      o_res.valid = result;
      if (result) begin
        o_aoa.frame   = 1'b1;
        o_aoa.invalid = invalid_r;
        if (!invalid_r) begin
          o_aoa.clip  = clip;
          o_aoa.pdoa  = pdoa;
          o_aoa.angle = angle;
          o_aoa.mag0  = mag0;
          o_aoa.mag1  = mag1;
        end
      end
    end
  end

  // ===========================================================================
  // Calibration
  // ===========================================================================
  mub_aoa_cal u_cal (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_start   (i_ctrl.cal_start),
      .i_load    (i_ctrl.cal_load),
      .i_log2n   (i_ctrl.cal_log2n),
      .i_count   (result && !invalid_r),
      .i_phasor_x(phasor_x),
      .i_phasor_y(phasor_y),
      .o_cal     (o_cal)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  // Clocks since the held result's i_sts_res.valid
  int age_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || run) age_r <= 0;
    else if (age_r < LATENCY + 1) age_r <= age_r + 1;
  end

  lag_with_result_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_lag.valid == i_sts_res.valid);

  one_result_at_a_time_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) run |-> !pending_r);

  result_in_time_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    pending_r && age_r == LATENCY - 1 |-> result || clear);

  result_not_early_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) result |-> age_r == LATENCY - 1);

  no_result_at_clear_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) clear |-> !o_res.valid);

  segments_known_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) frame_r |-> seg_r != 2'd3);
`endif

endmodule
