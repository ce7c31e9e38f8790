// =============================================================================
// formal_aoa.sv : AoA result timing, calibration run and antenna swap proof
// =============================================================================

module formal_aoa
  import mub_pkg::*;
(
    input logic          i_clk,
    input logic          reset,
    input mub_cfg_s      cfg,
    input mub_rx_cmd_s   rx_cmd,
    input mub_tl_s       tl,
    input mub_smp_s      smp,
    input mub_aoa_ctrl_s ctrl,
    input mub_sts_res_s  sts_res,
    input mub_aoa_lag_s  lag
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
  // Reset
  // ===========================================================================
  // Reset is free after the first clock
  logic init_r = 1'b1;
  logic rst_n;

  always_ff @(posedge i_clk) init_r <= 1'b0;

  assign rst_n = !init_r && !reset;

  mub_sts_res_s res;
  mub_aoa_res_s aoa;
  mub_aoa_cal_s cal;
  logic         swap;

  mub_aoa dut (
      .i_clk     (i_clk),
      .i_rst_n   (rst_n),
      .i_cfg     (cfg),
      .i_rx_cmd  (rx_cmd),
      .i_tl      (tl),
      .i_smp     (smp),
      .i_ctrl    (ctrl),
      .i_sts_res (sts_res),
      .i_lag     (lag),
      .o_res     (res),
      .o_aoa     (aoa),
      .o_cal     (cal),
      .o_ant_swap(swap)
  );

  // ===========================================================================
  // Environment of the STS unit
  // ===========================================================================
  // mub_sts gives at most one result between two clears. A result in a
  // clear's clock is left free, although mub_sts never gives one.
  logic clear;
  logic given_r;

  assign clear = rx_cmd.abort || tl.abort || tl.frame_start;

  always_ff @(posedge i_clk) begin
    if (!rst_n || clear) given_r <= 1'b0;
    else if (sts_res.valid) given_r <= 1'b1;
  end

  always_comb begin
    if (given_r && !clear) assume (!sts_res.valid);
  end

  // ===========================================================================
  // Frame model
  // ===========================================================================
  // A frame start with rx_cmd.abort in its clock starts no frame, as in mub_sts
  logic       frame_r;
  logic [1:0] seg_r;
  logic       accepted;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      frame_r <= 1'b0;
      seg_r   <= '0;
    end else if (tl.frame_start) begin
      frame_r <= cfg.sts_mode && cfg.aoa_mode && !rx_cmd.abort;
      seg_r   <= cfg.sts_seg;
    end else if (clear) begin
      frame_r <= 1'b0;
    end
  end

  assign accepted = sts_res.valid && frame_r && !clear;

  // ===========================================================================
  // Result model
  // ===========================================================================
  logic               pending_r;
  logic         [6:0] age_r;
  mub_sts_res_s       held_r;
  logic               invalid_r;
  logic               delivered_r;
  logic               due;

  assign due = pending_r && (age_r == 7'(LATENCY)) && !clear;

  always_ff @(posedge i_clk) begin
    if (!rst_n || clear) begin
      pending_r   <= 1'b0;
      age_r       <= '0;
      delivered_r <= 1'b0;
    end else if (accepted) begin
      pending_r   <= 1'b1;
      age_r       <= 7'd1;
      held_r      <= sts_res;
      invalid_r   <= (seg_r == 2'd0) || sts_res.fail || !lag.other_ok;
      delivered_r <= 1'b0;
    end else if (pending_r) begin
      age_r <= age_r + 7'd1;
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
  logic [3:0] log2n_r;
  logic       load_r;
  logic [8:0] count_r;
  logic       complete_r;
  logic [4:0] since_r;
  logic [8:0] run_size;
  logic       counted;
  logic       done;

  assign run_size = 9'd1 << log2n_r;
  assign counted  = busy_r && !complete_r && (count_r < run_size) && !ctrl.cal_start
                 && res.valid && aoa.frame && !aoa.invalid;
  assign done     = complete_r && (since_r == 5'(CAL_LATENCY)) && !ctrl.cal_start;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      busy_r     <= 1'b0;
      log2n_r    <= '0;
      load_r     <= 1'b0;
      count_r    <= '0;
      complete_r <= 1'b0;
      since_r    <= '0;
    end else if (ctrl.cal_start) begin
      busy_r     <= 1'b1;
      log2n_r    <= (ctrl.cal_log2n > 4'(LOG2N_MAX)) ? 4'(LOG2N_MAX) : ctrl.cal_log2n;
      load_r     <= ctrl.cal_load;
      count_r    <= '0;
      complete_r <= 1'b0;
      since_r    <= '0;
    end else if (counted) begin
      count_r <= count_r + 9'd1;
      if (count_r + 9'd1 == run_size) begin
        complete_r <= 1'b1;
        since_r    <= 5'd1;
      end
    end else if (complete_r) begin
      since_r <= since_r + 5'd1;
      if (done) begin
        complete_r <= 1'b0;
        busy_r     <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Antenna swap model
  // ===========================================================================
  // Change k of a frame falls in the clock that carries sample x_s - 512 of
  // the swap table, from the clock after the frame's SFD
  logic              sfd_seen_r;
  logic              armed_r;
  logic              sfd_start;
  logic [       1:0] swaps_left_r;
  logic [SIDX_W-1:0] target_r;
  logic [SIDX_W-1:0] step_r;
  logic [SIDX_W-1:0] ahead;
  logic              carried;
  logic              swap_prev_r;
  logic              settled_r;
  logic              change_due_r;
  logic [       1:0] changes_r;
  logic [       2:0] changes;
  logic              changed;

  assign sfd_start = tl.sfd && frame_r && !sfd_seen_r && !clear;
  assign ahead     = target_r - smp.idx;
  assign carried   = smp.valid && (swaps_left_r != '0) && (ahead < SIDX_W'(LANES));

  always_ff @(posedge i_clk) begin
    if (!rst_n || clear) begin
      sfd_seen_r   <= 1'b0;
      armed_r      <= 1'b0;
      swaps_left_r <= '0;
    end else if (sfd_start) begin
      sfd_seen_r <= 1'b1;
      armed_r    <= seg_r != 2'd0;
      if (seg_r == 2'd1) begin
        swaps_left_r <= 2'd2;
        target_r     <= tl.sfd_idx + SWAP_FIRST_TWO;
        step_r       <= SWAP_STEP_TWO;
      end else if (seg_r != 2'd0) begin
        swaps_left_r <= 2'd2;
        target_r     <= tl.sfd_idx + SWAP_FIRST_FOUR;
        step_r       <= SWAP_STEP_FOUR;
      end
    end else if (carried) begin
      swaps_left_r <= swaps_left_r - 2'd1;
      target_r     <= target_r + step_r;
    end
  end

  // Changes of o_ant_swap that no clear or reset made, counted per frame
  assign changed = settled_r && (swap != swap_prev_r);
  assign changes = 3'(changes_r) + 3'(changed);

  always_ff @(posedge i_clk) begin
    swap_prev_r  <= swap;
    settled_r    <= rst_n && !clear;
    change_due_r <= rst_n && !clear && !sfd_start && carried;
    if (!rst_n || clear) changes_r <= '0;
    else changes_r <= 2'(changes);
  end

  // ===========================================================================
  // Properties
  // ===========================================================================
  always_comb begin
    if (rst_n) begin
      // AoA frame: the held result comes exactly LATENCY clocks after it was
      // accepted, once, never in a clear's clock, with its own fields
      if (frame_r) begin
        assert (res.valid == due);
        if (res.valid) assert (!delivered_r);
        if (clear) assert (!res.valid);
        if (due) begin
          assert (res.fail == held_r.fail);
          assert (res.diff == held_r.diff);
          assert (res.quality == held_r.quality);
          assert (res.ctr == held_r.ctr);
        end
        assert (aoa.frame == res.valid);
        assert (aoa.invalid == (res.valid && invalid_r));
        if (!res.valid || invalid_r) begin
          assert (!aoa.clip && aoa.pdoa == '0 && aoa.angle == '0);
          assert (aoa.mag0 == '0 && aoa.mag1 == '0);
        end
      end

      // Any other frame: the STS result passes in its own clock
      if (!frame_r) begin
        assert (res == sts_res);
        assert (aoa == '0);
        assert (!pending_r);
      end

      // Calibration run
      assert (count_r <= run_size);
      assert (dut.u_cal.add == counted);
      assert (cal.done == done);
      assert (cal.load == (done && load_r));
      assert (cal.busy == busy_r);

      // Antenna swap
      assert (changes <= 3'd2);
      if (!settled_r) assert (!swap);
      if (!frame_r || seg_r == 2'd0) assert (!swap);
      if (settled_r) assert (changed == change_due_r);
    end
  end

  // ===========================================================================
  // Invariants
  // ===========================================================================
  // The bounded runs of the planted faults leave them out, so that a fault
  // shows on the properties above.
`ifndef NO_INVARIANTS
  // The schedule of one frame in clocks after its result was accepted, and
  // that of a completed run in clocks after its last counted result
  localparam logic [3:0] ST_IDLE = 4'd0;
  localparam logic [3:0] ST_MUL = 4'd1;
  localparam logic [3:0] ST_PHASE = 4'd6;
  localparam logic [3:0] ST_ROOT = 4'd11;
  localparam logic [3:0] ST_ANGLE = 4'd12;

  logic [3:0] state;
  logic [3:0] state_expected;
  logic       cordic_busy;
  logic       sqrt_busy;
  logic [6:0] cordic_start;

  assign state = 4'(dut.u_phase.state_r);

  always_comb begin
    if (age_r <= 7'd8) state_expected = ST_MUL;
    else if (age_r <= 7'd12) state_expected = 4'(age_r - 7'd7);
    else if (age_r <= 7'd30) state_expected = ST_PHASE;
    else if (age_r <= 7'd34) state_expected = 4'(age_r - 7'd24);
    else if (age_r <= 7'd51) state_expected = ST_ROOT;
    else if (age_r <= 7'd68) state_expected = ST_ANGLE;
    else state_expected = ST_IDLE;

    cordic_busy  = (age_r >= 7'd14 && age_r <= 7'd29) || (age_r >= 7'd31 && age_r <= 7'd46)
                || (age_r >= 7'd52 && age_r <= 7'd67);
    cordic_start = (age_r <= 7'd29) ? 7'd14 : ((age_r <= 7'd46) ? 7'd31 : 7'd52);
    sqrt_busy    = age_r >= 7'd35 && age_r <= 7'd50;
  end

  always_comb begin
    if (rst_n) begin
      // Frame and result
      assert (dut.frame_r == frame_r);
      assert (dut.seg_r == seg_r);
      assert (dut.sfd_seen_r == sfd_seen_r);
      assert (dut.pending_r == pending_r);
      if (sfd_seen_r) assert (frame_r);
      if (pending_r) assert (given_r && !delivered_r);
      if (delivered_r) assert (given_r && frame_r);
      if (!frame_r) assert (!delivered_r);
      if (pending_r) begin
        assert (age_r >= 7'd1 && age_r <= 7'(LATENCY));
        assert (dut.res_r.fail == held_r.fail && dut.res_r.diff == held_r.diff);
        assert (dut.res_r.quality == held_r.quality && dut.res_r.ctr == held_r.ctr);
        assert (dut.invalid_r == invalid_r);
        assert (state == state_expected);
        assert (dut.u_phase.step_r == ((state == ST_MUL) ? 3'(age_r - 7'd1) : 3'd0));
        assert (dut.u_phase.start_phase_r == (age_r == 7'd13));
        assert (dut.u_phase.done_r == (age_r == 7'(LATENCY)));
        assert (dut.u_phase.u_cordic.busy_r == cordic_busy);
        assert (dut.u_phase.u_cordic.done_r == (age_r == 7'd30 || age_r == 7'd47 || age_r == 7'd68));
        assert (dut.u_phase.u_cordic.iter_r == (cordic_busy ? 4'(age_r - cordic_start) : 4'd0));
        assert (dut.u_phase.u_sqrt.busy_r == sqrt_busy);
        assert (dut.u_phase.u_sqrt.done_r == (age_r == 7'd51));
        assert (dut.u_phase.u_sqrt.iter_r == (sqrt_busy ? 4'(age_r - 7'd35) : 4'd0));
      end else begin
        assert (state == ST_IDLE && dut.u_phase.step_r == '0);
        assert (!dut.u_phase.start_phase_r && !dut.u_phase.done_r);
        assert (!dut.u_phase.u_cordic.busy_r && !dut.u_phase.u_cordic.done_r);
        assert (dut.u_phase.u_cordic.iter_r == '0);
        assert (!dut.u_phase.u_sqrt.busy_r && !dut.u_phase.u_sqrt.done_r);
        assert (dut.u_phase.u_sqrt.iter_r == '0);
      end

      // Calibration run
      assert (dut.u_cal.busy_r == busy_r);
      assert (dut.u_cal.log2n_r == log2n_r);
      assert (dut.u_cal.load_r == load_r);
      assert (dut.u_cal.count_r == count_r);
      assert (dut.u_cal.counting_r == (busy_r && !complete_r));
      assert (log2n_r <= 4'(LOG2N_MAX));
      if (busy_r && !complete_r) assert (count_r < run_size);
      if (complete_r) begin
        assert (busy_r && count_r == run_size);
        assert (since_r >= 5'd1 && since_r <= 5'(CAL_LATENCY));
      end
      assert (dut.u_cal.finish_r == (complete_r && since_r == 5'd1));
      assert (dut.u_cal.u_cordic.busy_r == (complete_r && since_r >= 5'd2 && since_r <= 5'd17));
      assert (dut.u_cal.u_cordic.iter_r == (dut.u_cal.u_cordic.busy_r ? 4'(since_r - 5'd2) : 4'd0));
      assert (dut.u_cal.u_cordic.done_r == (complete_r && since_r == 5'd18));
      assert (dut.u_cal.part_valid_r == (complete_r && since_r == 5'd19));
      assert (dut.u_cal.prod_valid_r == (complete_r && since_r == 5'd20));
      assert (dut.u_cal.done_r == (complete_r && since_r == 5'(CAL_LATENCY)));

      // Antenna swap
      assert (dut.swaps_left_r == swaps_left_r);
      assert (swaps_left_r != 2'd3);
      if (swaps_left_r != '0) begin
        assert (dut.swap_idx_r == target_r);
        assert (dut.swap_step_r == step_r);
      end
      assert (swap == (swaps_left_r == 2'd1));
      if (!armed_r) assert (swaps_left_r == '0);
      if (armed_r) assert (sfd_seen_r && seg_r != 2'd0);
      assert (changes == (armed_r ? 3'd2 - 3'(swaps_left_r) : 3'd0));
    end
  end
`endif

  // ===========================================================================
  // Reach
  // ===========================================================================
`ifdef COVERS
  always_comb begin
    if (rst_n) begin
      cover (frame_r && sts_res.valid && !clear && seg_r == 2'd2);
      cover (pending_r && age_r == 7'd12 && !invalid_r);
      cover (busy_r && log2n_r == 4'd0);
      cover (armed_r && swap);
      cover (armed_r && changes == 3'd2);
    end
  end
`endif

endmodule
