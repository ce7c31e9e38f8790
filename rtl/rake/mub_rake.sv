// =============================================================================
// mub_rake.sv : 16-finger RAKE with MRC and pilot tracking
// =============================================================================

module mub_rake
  import mub_pkg::*;
  import mub_rake_pkg::*;
(
    input  logic         i_clk,
    input  logic         i_rst_n,
    input  mub_cfg_s     i_cfg,
    input  mub_rx_cmd_s  i_rx_cmd,
    input  mub_smp_s     i_smp,
    input  mub_tl_s      i_tl,
    input  mub_fingers_s i_fingers,
    input  mub_rxhdr_s   i_rxhdr,
    output mub_sym_s     o_sym
);

  typedef enum logic [2:0] {
    RUN_IDLE,
    RUN_ARM,
    RUN_CHECK,
    RUN_LOAD,
    RUN_BUSY
  } run_e;

  run_e     run_state_r;
  logic     run_idle;
  logic     run_active;
  mub_sym_s track_sym;

  assign run_idle   = (run_state_r == RUN_IDLE);
  assign run_active = !run_idle;

  // ---------------------------------------------------------------------------
  // Sample store
  // ---------------------------------------------------------------------------
  logic   [SIDX_W-1:0] store_idx;
  cplx8_t [ LANES-1:0] store_samples;

  mub_rake_store u_store (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_smp    (i_smp),
      .o_idx    (store_idx),
      .o_samples(store_samples)
  );

  // ---------------------------------------------------------------------------
  // Next frame
  // ---------------------------------------------------------------------------
  // Settings, SFD and fingers of the frame that acquisition is on. A frame
  // still draining in the fingers keeps its own copy in the run registers.
  logic                        next_open_r;
  logic         [ RECIP_W-1:0] next_recip_r;
  logic                        next_have_sfd_r;
  logic         [  SIDX_W-1:0] next_sfd_idx_r;
  logic         [         5:0] next_frac0_r;
  logic         [         5:0] next_frac_sfd_r;
  logic signed  [ MOVED_W-1:0] next_moved_r;
  logic         [  SIDX_W-1:0] next_base_r;
  logic signed  [   ACC_W-1:0] next_phase_r;
  logic signed  [   ACC_W-1:0] next_fine_r;
  logic         [         2:0] next_settle_r;
  logic signed  [         6:0] next_lead_r;
  logic signed  [ RATE_W+11:0] next_motion_r;
  logic                        next_change;
  logic                        center_busy;
  logic signed  [CENTER_W-1:0] center;
  logic signed  [  RATE_W-1:0] next_rate_r;
  logic                        next_have_fingers_r;
  mub_fingers_s                next_fingers_r;
  logic                        next_ready;
  logic                        run_abort;

  assign next_change = i_tl.frame_start || (i_tl.pair && i_tl.est_start && next_open_r) ||
                       (i_tl.sfd && next_open_r) || center_busy;
  assign next_ready  = next_open_r && next_have_sfd_r && next_have_fingers_r &&
                       (next_settle_r == 3'd7);
  assign run_abort = i_rx_cmd.abort;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || run_abort || i_tl.abort) begin
      next_open_r         <= 1'b0;
      next_recip_r        <= '0;
      next_have_sfd_r     <= 1'b0;
      next_sfd_idx_r      <= '0;
      next_frac0_r        <= '0;
      next_frac_sfd_r     <= '0;
      next_settle_r       <= '0;
      next_rate_r         <= '0;
      next_have_fingers_r <= 1'b0;
      next_fingers_r      <= '0;
    end else begin
      if (next_change) next_settle_r <= '0;
      else if (next_settle_r != 3'd7) next_settle_r <= next_settle_r + 1'b1;
      if (i_tl.frame_start || (i_tl.pair && i_tl.est_start && next_open_r)) begin
        next_frac0_r <= i_tl.peak_frac;
      end
      // An STS frame has no header or payload, so it is never opened
      if (i_tl.frame_start) begin
        next_open_r         <= !i_cfg.sts_mode;
        next_recip_r        <= ratio_recip(i_cfg.carrier_ratio2);
        next_have_sfd_r     <= 1'b0;
        next_have_fingers_r <= 1'b0;
      end else if (next_ready && run_idle) begin
        next_open_r <= 1'b0;
      end
      if (i_tl.sfd && (next_open_r || i_tl.frame_start)) begin
        next_have_sfd_r <= 1'b1;
        next_sfd_idx_r  <= i_tl.sfd_idx;
        next_rate_r     <= RATE_W'(i_tl.drift >>> RATE_SHIFT);
        next_frac_sfd_r <= i_tl.peak_frac;
      end
      // An estimate with no pair at all sends no finger. The frame is then
      // despread on the tracked path alone, so that it still ends through
      // the header check.
      if (i_fingers.valid && (next_open_r || i_tl.frame_start)) begin
        next_have_fingers_r <= 1'b1;
        next_fingers_r      <= (i_fingers.used == '0) ? single_finger() : i_fingers;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // SFD reference and drift remainder
  // ---------------------------------------------------------------------------
  // The taps belong to the path's mean position over the estimate, its
  // centre, given against the tracked position at the estimate's first
  // pair. tl.sfd_idx is the floor of the tracked position at the SFD. The
  // motion from the centre to the SFD pair, and on over the 1,026 samples
  // to the header and 768 into it (1,794 rate / 2^24 in 1/64 sample), is
  // rounded to whole samples, which move the reference, and the remainder
  // in 1/64 sample starts the drift accumulator. A path that is already
  // more than half a sample off then needs no slip in the first blocks.
  // next_moved_r holds that motion plus half a sample, so its upper bits
  // are the rounded shift and its low six bits, less 32, the remainder.
  // The lead's own rounding to 1/64 sample is added back to the remainder.
  mub_rake_center u_center (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_clear      (run_abort || i_tl.abort),
      .i_frame_start(i_tl.frame_start),
      .i_n_cir      (i_cfg.n_cir),
      .i_pair       (i_tl.pair),
      .i_est_start  (i_tl.est_start),
      .i_negative   (i_tl.sign_valid && i_tl.sign_neg),
      .i_sfd        (i_tl.sfd),
      .i_peak_frac  (i_tl.peak_frac),
      .i_drift      (i_tl.drift),
      .i_close      (i_fingers.valid && next_open_r),
      .o_busy       (center_busy),
      .o_center     (center)
  );

  always_ff @(posedge i_clk) begin
    next_motion_r <= ((RATE_W + 12)'(next_rate_r) <<< 11) - ((RATE_W + 12)'(next_rate_r) <<< 8) +
                     ((RATE_W + 12)'(next_rate_r) <<< 1);
    next_lead_r <= 7'((next_motion_r + (RATE_W + 12)'(2 ** 23)) >>> 24);
    next_moved_r <= MOVED_W'(next_frac_sfd_r) - MOVED_W'(next_frac0_r) - MOVED_W'(center) +
                    MOVED_W'(next_lead_r) + MOVED_W'(32);
    next_fine_r <= ACC_W'(next_motion_r - ((RATE_W + 12)'(next_lead_r) <<< 24));
    next_phase_r <= ACC_W'(signed'({!next_moved_r[5], next_moved_r[4:0], {(DACC_W - 6) {1'b0}}})) +
                    next_fine_r;
    next_base_r <= SFD_TO_BASE - SIDX_W'(signed'(next_moved_r[MOVED_W-1:6]));
  end

  // ---------------------------------------------------------------------------
  // Run control
  // ---------------------------------------------------------------------------
  logic         [ RECIP_W-1:0] run_recip_r;
  logic         [  SIDX_W-1:0] run_sfd_end_r;
  logic         [  SIDX_W-1:0] run_sfd_base_r;
  logic signed  [   ACC_W-1:0] run_phase_r;
  logic signed  [  RATE_W-1:0] run_rate_r;
  mub_fingers_s                run_fingers_r;
  logic         [  SIDX_W-1:0] lead_r;
  logic signed  [OFFSET_W-1:0] lead_short_r;
  logic                        lead_ok_r;
  logic         [ FINGERS-1:0] finger_en;
  logic         [ FINGER_IW:0] used_r;
  logic                        late_r;
  logic                        rxhdr_valid_q;
  logic                        rxhdr_stop_q;
  logic                        end_known_r;
  logic         [ BLOCK_W-1:0] end_blocks_r;
  logic         [ BLOCK_W-1:0] blocks_out_r;
  logic         [  SIDX_W-1:0] end_span;
  logic                        block_done;
  logic                        frame_end;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_state_r    <= RUN_IDLE;
      run_recip_r    <= '0;
      run_sfd_end_r  <= '0;
      run_sfd_base_r <= '0;
      run_phase_r    <= '0;
      run_rate_r     <= '0;
      run_fingers_r  <= '0;
      lead_r         <= '0;
      lead_short_r   <= '0;
      lead_ok_r      <= 1'b0;
      used_r         <= '0;
      late_r         <= 1'b0;
    end else begin
      late_r <= 1'b0;
      unique case (run_state_r)
        RUN_IDLE: begin
          if (next_ready && !run_abort && !i_tl.abort) begin
            run_state_r    <= RUN_ARM;
            run_recip_r    <= next_recip_r;
            run_sfd_end_r  <= next_sfd_idx_r - END_ROUND;
            run_sfd_base_r <= next_sfd_idx_r - next_base_r;
            run_phase_r    <= next_phase_r;
            run_rate_r     <= next_rate_r;
            run_fingers_r  <= next_fingers_r;
          end
        end
        // First chip sample of bin 0, seen from the delayed word three
        // clocks on, when the fingers start counting
        RUN_ARM: begin
          lead_r      <= run_sfd_base_r - store_idx;
          run_state_r <= RUN_CHECK;
        end
        RUN_CHECK: begin
          lead_short_r <= OFFSET_W'(signed'(lead_r));
          lead_ok_r    <= !(|lead_r[SIDX_W-1:OFFSET_W-1]) || (&lead_r[SIDX_W-1:OFFSET_W-1]);
          run_state_r  <= RUN_LOAD;
        end
        RUN_LOAD: begin
          used_r      <= ($bits(used_r))'($countones(finger_en));
          late_r      <= (finger_en != run_fingers_r.used);
          run_state_r <= RUN_BUSY;
        end
        RUN_BUSY: ;
        default:  run_state_r <= RUN_IDLE;
      endcase
      if (run_abort || frame_end) run_state_r <= RUN_IDLE;
    end
  end

  // ---------------------------------------------------------------------------
  // Frame end
  // ---------------------------------------------------------------------------
  // The back end gives the frame's last sample once the header is decoded.
  // Blocks are counted from the SFD reference, rounded to the nearest block
  // so that the drift over the frame does not matter.
  assign end_span = i_rxhdr.end_idx - run_sfd_end_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rxhdr_valid_q <= 1'b0;
      rxhdr_stop_q  <= 1'b0;
      end_known_r   <= 1'b0;
      end_blocks_r  <= '0;
      blocks_out_r  <= '0;
    end else begin
      rxhdr_valid_q <= i_rxhdr.valid;
      rxhdr_stop_q  <= i_rxhdr.stop;
      if (run_idle) begin
        end_known_r  <= 1'b0;
        end_blocks_r <= '0;
        blocks_out_r <= '0;
      end else begin
        if (i_rxhdr.valid && !rxhdr_valid_q && !end_known_r) begin
          end_known_r <= 1'b1;
          if (end_span[SIDX_W-1]) end_blocks_r <= '0;
          else if (end_span[SIDX_W-2:BLOCK_W+9] != '0) end_blocks_r <= '1;
          else end_blocks_r <= end_span[BLOCK_W+8:9];
        end
        if (block_done) blocks_out_r <= blocks_out_r + 1'b1;
      end
    end
  end

  assign frame_end = run_active && ((i_rxhdr.stop && !rxhdr_stop_q) ||
                                    (end_known_r && blocks_out_r >= end_blocks_r));

  // ---------------------------------------------------------------------------
  // Fingers
  // ---------------------------------------------------------------------------
  logic signed [          1:0]      slip;
  logic        [SLIP_ID_W-1:0]      slip_block;
  delta_t      [SLIP_BLOCKS-1:0]    block_delta;
  delta_t      [  FINGERS-1:0]      hold_delta;
  tap_diff_t   [  FINGERS-1:0]      early_step_r;
  tap_diff_t   [  FINGERS-1:0]      late_step_r;
  logic        [  FINGERS-1:0]      req;
  logic        [  FINGERS-1:0][1:0] slot;
  desp_block_t [  FINGERS-1:0]      hold;
  logic        [  FINGERS-1:0]      ack;
  cplx16_t     [  FINGERS-1:0]      tap;
  logic signed [ OFFSET_W-1:0]      offset      [FINGERS];
  logic signed [   OFFSET_W:0]      offset_wide [FINGERS];
  logic signed [ OFFSET_W-1:0]      ref_offset;
  logic                             finger_load;

  assign finger_load = (run_state_r == RUN_LOAD);
  assign ref_offset  = lead_short_r + OFFSET_W'(TRACKED_BIN);

  for (genvar f = 0; f < FINGERS; f++) begin : g_finger
    // A finger whose first chip has already passed, or is out of the
    // counter's reach, stays off for the frame
    assign offset_wide[f] = (OFFSET_W + 1)'(lead_short_r) + (OFFSET_W + 1)'(run_fingers_r.f[f].bin);
    assign offset[f] = offset_wide[f][OFFSET_W-1:0];
    assign finger_en[f]   = run_fingers_r.used[f] && lead_ok_r &&
                            !(|offset_wide[f][OFFSET_W:OFFSET_W-1]);
    assign tap[f] = run_fingers_r.f[f].tap;

    mub_rake_finger u_finger (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_run       (run_active),
        .i_load      (finger_load),
        .i_enable    (finger_en[f]),
        .i_offset    (offset[f]),
        .i_slip      (slip),
        .i_slip_block(slip_block),
        .i_delta     (block_delta),
        .i_samples   (store_samples),
        .i_ack       (ack[f]),
        .o_req       (req[f]),
        .o_slot      (slot[f]),
        .o_hold      (hold[f]),
        .o_delta     (hold_delta[f])
    );
  end

  // ---------------------------------------------------------------------------
  // Neighbouring taps
  // ---------------------------------------------------------------------------
  // Each finger's weight moves toward the tap of the bin one sample earlier
  // or later as the path moves. These are kept as differences from the
  // finger's own tap. Where that bin holds no finger but the other side's
  // does, the weight falls to zero at half a sample, so that the edge of a
  // group of fingers gives no weight to the sample point that a slip moves
  // out of the group or into it. A finger with no neighbour keeps its tap.
  //
  // The fingers are taken one a clock from RUN_ARM on, in three stages. A
  // finger's steps are first used when its first block is combined, at
  // least 170 clocks after RUN_LOAD (assertion a_steps_ready).
  logic        [  FINGER_IW:0] scan_r;
  logic                        scan_valid_r;
  logic        [FINGER_IW-1:0] scan_finger_r;
  logic        [          9:0] scan_bin_r;
  cplx16_t                     scan_tap_r;
  logic        [  FINGERS-1:0] early_hit;
  logic        [  FINGERS-1:0] late_hit;
  logic                        hit_valid_r;
  logic        [FINGER_IW-1:0] hit_finger_r;
  cplx16_t                     hit_tap_r;
  logic        [  FINGERS-1:0] early_hit_r;
  logic        [  FINGERS-1:0] late_hit_r;
  logic        [  FINGERS-1:0] early_first;
  logic        [  FINGERS-1:0] late_first;
  cplx16_t                     early_tap;
  cplx16_t                     late_tap;
  cplx16_t                     early_to;
  cplx16_t                     late_to;
  cplx16_t                     minus_tap;

  function automatic tap_diff_t tap_step(input cplx16_t from, input cplx16_t to);
    tap_diff_t step;
    step.re = DIFF_W'(to.re) - DIFF_W'(from.re);
    step.im = DIFF_W'(to.im) - DIFF_W'(from.im);
    return step;
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || run_idle) begin
      scan_r       <= (FINGER_IW + 1)'(FINGERS);
      scan_valid_r <= 1'b0;
      hit_valid_r  <= 1'b0;
    end else begin
      if (run_state_r == RUN_ARM) scan_r <= '0;
      else if (scan_r != (FINGER_IW + 1)'(FINGERS)) scan_r <= scan_r + 1'b1;
      scan_valid_r <= (run_state_r != RUN_ARM) && (scan_r != (FINGER_IW + 1)'(FINGERS));
      hit_valid_r  <= scan_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    scan_finger_r <= scan_r[FINGER_IW-1:0];
    scan_bin_r    <= run_fingers_r.f[scan_r[FINGER_IW-1:0]].bin;
    scan_tap_r    <= run_fingers_r.f[scan_r[FINGER_IW-1:0]].tap;
  end

  always_comb begin
    for (int g = 0; g < FINGERS; g++) begin
      early_hit[g] = run_fingers_r.used[g] &&
                     ({1'b0, run_fingers_r.f[g].bin} + 11'd1 == {1'b0, scan_bin_r});
      late_hit[g]  = run_fingers_r.used[g] &&
                     ({1'b0, run_fingers_r.f[g].bin} == {1'b0, scan_bin_r} + 11'd1);
    end
  end

  always_ff @(posedge i_clk) begin
    hit_finger_r <= scan_finger_r;
    hit_tap_r    <= scan_tap_r;
    early_hit_r  <= early_hit;
    late_hit_r   <= late_hit;
  end

  // Lowest matching finger on each side, one-hot
  always_comb begin
    early_first = early_hit_r & (~early_hit_r + 1'b1);
    late_first  = late_hit_r & (~late_hit_r + 1'b1);
    early_tap   = '0;
    late_tap    = '0;
    for (int g = 0; g < FINGERS; g++) begin
      early_tap |= early_first[g] ? run_fingers_r.f[g].tap : '0;
      late_tap  |= late_first[g] ? run_fingers_r.f[g].tap : '0;
    end
    minus_tap.re = -hit_tap_r.re;
    minus_tap.im = -hit_tap_r.im;
    if (early_hit_r == '0 && late_hit_r == '0) begin
      early_to = hit_tap_r;
      late_to  = hit_tap_r;
    end else begin
      early_to = (early_hit_r != '0) ? early_tap : minus_tap;
      late_to  = (late_hit_r != '0) ? late_tap : minus_tap;
    end
  end

  always_ff @(posedge i_clk) begin
    if (hit_valid_r) begin
      early_step_r[hit_finger_r] <= tap_step(hit_tap_r, early_to);
      late_step_r[hit_finger_r]  <= tap_step(hit_tap_r, late_to);
    end
  end

  // ---------------------------------------------------------------------------
  // Combining
  // ---------------------------------------------------------------------------
  logic        head_ready;
  comb_block_t head_block;
  logic [ENERGY_W-1:0] head_energy;
  logic        take;

  mub_rake_mrc u_mrc (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_run  (run_active),
      .i_req  (req),
      .i_slot (slot),
      .i_hold (hold),
      .i_tap  (tap),
      .i_early(early_step_r),
      .i_late (late_step_r),
      .i_delta(hold_delta),
      .i_used (used_r),
      .i_take (take),
      .o_ack  (ack),
      .o_ready(head_ready),
      .o_block(head_block),
      .o_energy(head_energy)
  );

  // ---------------------------------------------------------------------------
  // Tracking and output
  // ---------------------------------------------------------------------------
  mub_rake_track u_track (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_run       (run_active),
      .i_ready     (head_ready),
      .i_block     (head_block),
      .i_energy    (head_energy),
      .i_recip     (run_recip_r),
      .i_base_rate (run_rate_r),
      .i_ref_load  (finger_load),
      .i_ref_offset(ref_offset),
      .i_ref_phase (run_phase_r),
      .o_take      (take),
      .o_slip      (slip),
      .o_slip_block(slip_block),
      .o_delta     (block_delta),
      .o_sym       (track_sym),
      .o_block_done(block_done)
  );

  // Symbols stop in the clock after an abort or stop
  assign o_sym = run_active ? track_sym : '0;

  // ---------------------------------------------------------------------------
  // Unused inputs
  // ---------------------------------------------------------------------------
  logic unused_inputs;

  assign unused_inputs = ^{i_cfg, i_rx_cmd.arm, i_rx_cmd.restart, i_tl, run_fingers_r.valid};

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  a_no_sym_while_arming :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    track_sym.valid |-> !(run_state_r inside {RUN_ARM, RUN_CHECK, RUN_LOAD}));
  a_no_block_past_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (block_done && end_known_r) |-> blocks_out_r < end_blocks_r);
  a_fingers_in_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !late_r);
  a_fingers_not_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    next_have_fingers_r |-> next_fingers_r.used != '0);
  a_base_within_two :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    next_ready |-> (next_base_r - SFD_TO_BASE + SIDX_W'(2)) <= SIDX_W'(4));
  a_used_fingers :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (run_state_r == RUN_BUSY) |-> used_r != '0);
  a_steps_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (req != '0) |-> (scan_r == (FINGER_IW + 1)'(FINGERS)) && !scan_valid_r && !hit_valid_r);

endmodule
