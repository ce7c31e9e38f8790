// =============================================================================
// mub_aoa_sva.sv : AoA unit proof properties as concurrent SVA
// =============================================================================

module mub_aoa_sva
  import mub_pkg::*;
(
    input logic          i_clk,
    input logic          i_rst_n,
    input mub_cfg_s      i_cfg,
    input mub_rx_cmd_s   i_rx_cmd,
    input mub_tl_s       i_tl,
    input mub_smp_s      i_smp,
    input mub_aoa_ctrl_s i_ctrl,
    input mub_sts_res_s  i_sts_res,
    input mub_aoa_lag_s  i_lag,
    input mub_sts_res_s  o_res,
    input mub_aoa_res_s  o_aoa,
    input mub_aoa_cal_s  o_cal,
    input logic          o_ant_swap,
    input logic          cal_add
);

  localparam int LATENCY = 69;
  localparam int CAL_LATENCY = 21;
  localparam int LOG2N_MAX = 8;

  // Swap samples x_s - 512 with x_s = sfd_idx + 1024 + 5120 s
  localparam int CHIPS_AFTER_SFD = 1024;
  localparam int SEGMENT_PERIOD = 5120;
  localparam int SWAP_LEAD = 512;
  localparam logic [SIDX_W-1:0] SWAP_FIRST_TWO = SIDX_W'(CHIPS_AFTER_SFD - SWAP_LEAD);
  localparam logic [SIDX_W-1:0] SWAP_FIRST_FOUR = SIDX_W'(CHIPS_AFTER_SFD + SEGMENT_PERIOD - SWAP_LEAD);
  localparam logic [SIDX_W-1:0] SWAP_STEP_TWO = SIDX_W'(SEGMENT_PERIOD);
  localparam logic [SIDX_W-1:0] SWAP_STEP_FOUR = SIDX_W'(2 * SEGMENT_PERIOD);

  // ===========================================================================
  // Frame and result model
  // ===========================================================================
  logic               clear;
  logic               given_r;
  logic               frame_r;
  logic         [1:0] seg_r;
  logic               accepted;
  logic               pending_r;
  int                 age_r;
  mub_sts_res_s       held_r;
  logic               invalid_r;
  logic               delivered_r;
  logic               due;

  assign clear    = i_rx_cmd.abort || i_tl.abort || i_tl.frame_start;
  assign accepted = i_sts_res.valid && frame_r && !clear;
  assign due      = pending_r && (age_r == LATENCY) && !clear;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clear) given_r <= 1'b0;
    else if (i_sts_res.valid) given_r <= 1'b1;

    if (!i_rst_n) begin
      frame_r <= 1'b0;
      seg_r   <= '0;
    end else if (i_tl.frame_start) begin
      frame_r <= i_cfg.sts_mode && i_cfg.aoa_mode && !i_rx_cmd.abort;
      seg_r   <= i_cfg.sts_seg;
    end else if (clear) begin
      frame_r <= 1'b0;
    end

    if (!i_rst_n || clear) begin
      pending_r   <= 1'b0;
      age_r       <= 0;
      delivered_r <= 1'b0;
    end else if (accepted) begin
      pending_r   <= 1'b1;
      age_r       <= 1;
      held_r      <= i_sts_res;
      invalid_r   <= (seg_r == 2'd0) || i_sts_res.fail || !i_lag.other_ok;
      delivered_r <= 1'b0;
    end else if (pending_r) begin
      age_r <= age_r + 1;
      if (due) begin
        pending_r   <= 1'b0;
        delivered_r <= 1'b1;
      end
    end
  end

  // ===========================================================================
  // Calibration model
  // ===========================================================================
  logic       busy_r;
  int         log2n_r;
  logic       load_r;
  int         count_r;
  logic       complete_r;
  int         since_r;
  logic       counted;
  logic       done;

  assign counted = busy_r && !complete_r && (count_r < (1 << log2n_r)) && !i_ctrl.cal_start
                && o_res.valid && o_aoa.frame && !o_aoa.invalid;
  assign done    = complete_r && (since_r == CAL_LATENCY) && !i_ctrl.cal_start;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r     <= 1'b0;
      log2n_r    <= 0;
      load_r     <= 1'b0;
      count_r    <= 0;
      complete_r <= 1'b0;
      since_r    <= 0;
    end else if (i_ctrl.cal_start) begin
      busy_r     <= 1'b1;
      log2n_r    <= (int'(i_ctrl.cal_log2n) > LOG2N_MAX) ? LOG2N_MAX : int'(i_ctrl.cal_log2n);
      load_r     <= i_ctrl.cal_load;
      count_r    <= 0;
      complete_r <= 1'b0;
      since_r    <= 0;
    end else if (counted) begin
      count_r <= count_r + 1;
      if (count_r + 1 == (1 << log2n_r)) begin
        complete_r <= 1'b1;
        since_r    <= 1;
      end
    end else if (complete_r) begin
      since_r <= since_r + 1;
      if (done) begin
        complete_r <= 1'b0;
        busy_r     <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Antenna swap model
  // ===========================================================================
  logic              sfd_seen_r;
  logic              sfd_start;
  logic [       1:0] swaps_left_r;
  logic [SIDX_W-1:0] target_r;
  logic [SIDX_W-1:0] step_r;
  logic [SIDX_W-1:0] ahead;
  logic              carried;
  logic              swap_prev_r;
  logic              settled_r;
  logic              change_due_r;
  int                changes_r;
  int                changes;
  logic              changed;

  assign sfd_start = i_tl.sfd && frame_r && !sfd_seen_r && !clear;
  assign ahead     = target_r - i_smp.idx;
  assign carried   = i_smp.valid && (swaps_left_r != '0) && (ahead < SIDX_W'(LANES));
  assign changed   = settled_r && (o_ant_swap != swap_prev_r);
  assign changes   = changes_r + int'(changed);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clear) begin
      sfd_seen_r   <= 1'b0;
      swaps_left_r <= '0;
    end else if (sfd_start) begin
      sfd_seen_r <= 1'b1;
      if (seg_r == 2'd1) begin
        swaps_left_r <= 2'd2;
        target_r     <= i_tl.sfd_idx + SWAP_FIRST_TWO;
        step_r       <= SWAP_STEP_TWO;
      end else if (seg_r != 2'd0) begin
        swaps_left_r <= 2'd2;
        target_r     <= i_tl.sfd_idx + SWAP_FIRST_FOUR;
        step_r       <= SWAP_STEP_FOUR;
      end
    end else if (carried) begin
      swaps_left_r <= swaps_left_r - 2'd1;
      target_r     <= target_r + step_r;
    end

    swap_prev_r  <= o_ant_swap;
    settled_r    <= i_rst_n && !clear;
    change_due_r <= i_rst_n && !clear && !sfd_start && carried;
    if (!i_rst_n || clear) changes_r <= 0;
    else changes_r <= changes;
  end

  // ===========================================================================
  // Properties
  // ===========================================================================
  // The proof assumes this of mub_sts, and the unit tests keep to it except in
  // aoa_overlap, which is not rerun here
  f_aoa_one_result :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) given_r && !clear |-> !i_sts_res.valid);

  f_aoa_result_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) frame_r |-> o_res.valid == due);

  f_aoa_result_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) frame_r && o_res.valid |-> !delivered_r);

  f_aoa_no_result_at_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) frame_r && clear |-> !o_res.valid);

  f_aoa_result_fields :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    frame_r && due |-> o_res.fail == held_r.fail && o_res.diff == held_r.diff
                       && o_res.quality == held_r.quality && o_res.ctr == held_r.ctr);

  f_aoa_flags :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    frame_r |-> o_aoa.frame == o_res.valid && o_aoa.invalid == (o_res.valid && invalid_r));

  f_aoa_invalid_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    frame_r && (!o_res.valid || invalid_r) |-> !o_aoa.clip && o_aoa.pdoa == '0 && o_aoa.angle == '0
                                               && o_aoa.mag0 == '0 && o_aoa.mag1 == '0);

  f_aoa_other_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !frame_r |-> o_res == i_sts_res && o_aoa == '0);

  f_cal_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cal_add == counted);

  f_cal_count_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= (1 << log2n_r));

  f_cal_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_cal.done == done);

  f_cal_load :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_cal.load == (done && load_r));

  f_cal_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_cal.busy == busy_r);

  f_swap_changes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) changes <= 2);

  f_swap_low_after_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !settled_r |-> !o_ant_swap);

  f_swap_aoa_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !frame_r || seg_r == 2'd0 |-> !o_ant_swap);

  f_swap_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) settled_r |-> changed == change_due_r);

endmodule
