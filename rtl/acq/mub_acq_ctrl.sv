// =============================================================================
// mub_acq_ctrl.sv : search, pair tracking, SFD search and timeline
// =============================================================================

module mub_acq_ctrl
  import mub_pkg::*;
  import mub_acq_pkg::*;
(
    input logic                     i_clk,
    input logic                     i_rst_n,
    input logic        [       7:0] i_n_rep,
    input logic        [       4:0] i_carrier_ratio2,
    input logic                     i_sts_mode,
    input logic        [       1:0] i_sts_seg,
    input mub_rx_cmd_s              i_rx_cmd,
    input logic        [SIDX_W-1:0] i_smp_idx,
    input mub_rxhdr_s               i_rxhdr,

    // Correlator and detection streams
    input logic    [SIDX_W-1:0] i_raw_idx,
    input cplx17_t [ LANES-1:0] i_raw_ca,
    input metric_s              i_metric,
    input logic                 i_thr_valid,

    // Pair window unit
    output logic                    o_trk_flush,
    output logic                    o_trk_arm,
    output logic       [SIDX_W-1:0] o_trk_first,
    output logic       [       2:0] o_trk_cap_slot,
    output logic                    o_trk_confirm,
    input  logic                    i_trk_done,
    input  logic                    i_trk_found,
    input  logic       [ POS_W-1:0] i_trk_pos,
    input  pair_vals_s              i_trk_vals,

    // Carrier offset unit
    output logic                      o_fq_clear,
    output logic                      o_fq_go,
    output freq_mode_e                o_fq_mode,
    output logic                      o_fq_odd,
    output logic                      o_fq_flip,
    output pair_vals_s                o_fq_vals,
    output logic        [        4:0] o_ratio2,
    input  logic                      i_fq_busy,
    input  logic                      i_fq_fine_done,
    input  logic                      i_fq_reject,
    input  logic                      i_fq_beta0_neg,
    input  logic signed [ FREQ_W-1:0] i_fq_freq,
    input  logic signed [DRIFT_W-1:0] i_fq_drift,

    // Outputs
    output logic         o_corr_valid,
    output logic         o_hold,
    output mub_tl_s      o_tl,
    output mub_acq_evt_s o_evt
);

  localparam int REFILL_W = 10;
  localparam int METRIC_CLEAR = 2 * REFILL_CLOCKS;

  // A first crossing looks back this many clocks, so that the look-back and
  // the candidate window together span a whole pair
  localparam int LOOK_CLOCKS = PAIR_SAMPLES / LANES + 1 - CAND_CLOCKS;
  localparam int SEARCH_CLEAR = METRIC_CLEAR + LOOK_CLOCKS;

  // Largest lane, two stages
  localparam int PICK_LATENCY = 2;

  // After reset the delay lines and pipelines hold power-up contents, so the
  // look-back opens only in the first clock whose metric spans samples of
  // the front end's known output alone
  localparam int METRIC_KNOWN = FE_LATENCY + (METRIC_SPAN + LANES - 1) / LANES + GOLAY_LATENCY
                              + METRIC_LATENCY + PICK_LATENCY;
  localparam int RESET_CLEAR = METRIC_KNOWN + LOOK_CLOCKS;

  if (RESET_CLEAR >= 2 ** REFILL_W || SEARCH_CLEAR > RESET_CLEAR) begin : g_refill_check
    $error("refill counts do not fit the refill counter");
  end

  localparam int CONFIRM_LEAD = PAIR_SAMPLES - 3;

  // Release when lane 2 of the front end reaches the frame's end plus 1,024
  localparam int RELEASE_LEAD = SEG_SAMPLES - LANES + 1;

  // An STS frame has no header and ends 5120 N_seg samples after its SFD
  // reference, so its release is counted from the tracked peak
  localparam int STS_END_1 = SFD_OFFSET + STS_SEG_SAMPLES - 1 + RELEASE_LEAD;
  localparam int STS_END_2 = SFD_OFFSET + 2 * STS_SEG_SAMPLES - 1 + RELEASE_LEAD;
  localparam int STS_END_4 = SFD_OFFSET + STS_SEG_MAX * STS_SEG_SAMPLES - 1 + RELEASE_LEAD;

  // Lock is lost after this many pairs in a row without a detection at the peak
  localparam int LOCK_MISSES = 3;

  // Samples this close to the tracked peak count as the peak itself
  localparam int NEAR_SAMPLES = 4;

  // SFD pattern as seen in the sign history, newest pair at bit 0
  localparam logic [SFD_PAIRS-1:0] SFD_HIST = {<<{SFD_NEG}};

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_SEARCH,
    ST_CAND,
    ST_CONFIRM,
    ST_TRACK,
    ST_HDR,
    ST_REL
  } state_e;

  state_e                state_r;

  // ===========================================================================
  // Refill after a restart
  // ===========================================================================
  // The delayed a half correlations in the detection metric refill one pair
  // half after the correlator itself, so detection waits for both and then
  // for a full look-back.
  logic   [REFILL_W-1:0] refill_r;
  logic                  restart;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      refill_r <= REFILL_W'(RESET_CLEAR);
    end else if (restart) begin
      refill_r <= REFILL_W'(SEARCH_CLEAR);
    end else if (refill_r != '0) begin
      refill_r <= refill_r - 1'b1;
    end
  end

  assign o_corr_valid = refill_r <= REFILL_W'(SEARCH_CLEAR - REFILL_CLOCKS);

  // ===========================================================================
  // Largest lane of each detection clock
  // ===========================================================================
  metric_lane_s              pick01_b1;
  metric_lane_s              lane2_b1;
  logic         [SIDX_W-1:0] pick01_idx_b1;
  logic         [SIDX_W-1:0] lane2_idx_b1;
  logic                      any_det_b1;
  // The detect flag of the best lane is carried separately in any_det_b2
  /* verilator lint_off UNUSEDSIGNAL */
  metric_lane_s              best_b2;
  /* verilator lint_on UNUSEDSIGNAL */
  logic         [SIDX_W-1:0] best_idx_b2;
  logic                      any_det_b2;

  always_ff @(posedge i_clk) begin
    if (i_metric.lane[1].m > i_metric.lane[0].m) begin
      pick01_b1     <= i_metric.lane[1];
      pick01_idx_b1 <= i_metric.idx + SIDX_W'(1);
    end else begin
      pick01_b1     <= i_metric.lane[0];
      pick01_idx_b1 <= i_metric.idx;
    end
    lane2_b1     <= i_metric.lane[2];
    lane2_idx_b1 <= i_metric.idx + SIDX_W'(2);

    if (lane2_b1.m > pick01_b1.m) begin
      best_b2     <= lane2_b1;
      best_idx_b2 <= lane2_idx_b1;
    end else begin
      best_b2     <= pick01_b1;
      best_idx_b2 <= pick01_idx_b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      any_det_b1 <= 1'b0;
      any_det_b2 <= 1'b0;
    end else begin
      any_det_b1 <= i_metric.valid && (i_metric.lane[0].det || i_metric.lane[1].det
                                      || i_metric.lane[2].det);
      any_det_b2 <= any_det_b1;
    end
  end

  // ===========================================================================
  // Largest detected clock of the last LOOK_CLOCKS
  // ===========================================================================
  // A search that starts between a path and its echo, or among the sidelobes
  // just after a path, would otherwise open its window past the path and
  // close it just ahead of the path's next pair.
  logic                    look_on;
  logic                    look_valid_r;
  logic                    look_take;
  logic                    look_expire;
  logic       [CAND_W-1:0] look_left_r;
  logic       [ WIN_W-1:0] look_m_r;
  logic                    look_high_r;
  pair_vals_s              look_vals_r;
  logic       [SIDX_W-1:0] look_idx_r;
  logic                    look_wins;

  assign look_on     = (refill_r <= REFILL_W'(LOOK_CLOCKS)) && i_thr_valid;
  assign look_expire = look_left_r == CAND_W'(CAND_CLOCKS - LOOK_CLOCKS);
  assign look_take   = any_det_b2 && (!look_valid_r || look_expire || best_b2.m > look_m_r);
  assign look_wins   = look_valid_r && (look_m_r > best_b2.m);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      look_valid_r <= 1'b0;
      look_left_r  <= '0;
    end else if (!look_on || restart) begin
      look_valid_r <= 1'b0;
    end else if (look_take) begin
      look_valid_r <= 1'b1;
      look_left_r  <= CAND_W'(CAND_CLOCKS - 1);
    end else begin
      look_left_r <= look_left_r - 1'b1;
      if (look_expire) begin
        look_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (look_take) begin
      look_m_r    <= best_b2.m;
      look_high_r <= best_b2.high;
      look_vals_r <= best_b2.v;
      look_idx_r  <= best_idx_b2;
    end
  end

  // ===========================================================================
  // Sign of each pair at its a peak
  // ===========================================================================
  logic                      raw_armed_r;
  logic        [ SIDX_W-1:0] raw_target_r;
  logic        [ SIDX_W-1:0] raw_base_r    [LANES];
  logic        [ SIDX_W-1:0] raw_off_r1    [LANES];
  cplx17_t     [  LANES-1:0] raw_ca_r1;
  cplx17_t                   raw_first_r2;
  cplx17_t                   raw_second_r2;
  logic                      raw_hit_r2;
  cplx17_t                   raw_mean_r3;
  logic signed [2*REF_W-1:0] raw_re_r4;
  logic signed [2*REF_W-1:0] raw_im_r4;
  logic                      raw_hit_r3;
  logic                      raw_hit_r4;
  logic signed [  2*REF_W:0] raw_dot_r5;
  logic                      raw_hit_r5;
  ref_t                      ref_r;
  logic        [   CORR_W:0] raw_mag_r4;
  logic                      raw_weak_r5;
  logic        [   CORR_W:0] level_r;

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      raw_off_r1[lane] <= i_raw_idx - raw_base_r[lane];
    end
    raw_ca_r1 <= i_raw_ca;
    for (int lane = 0; lane < LANES; lane++) begin
      if (raw_off_r1[lane] == '0) begin
        raw_first_r2 <= raw_ca_r1[lane];
      end
      if (raw_off_r1[lane] == SIDX_W'(1)) begin
        raw_second_r2 <= raw_ca_r1[lane];
      end
    end
    raw_mean_r3 <= corr_mean(raw_first_r2, raw_second_r2);
    raw_re_r4   <= raw_mean_r3.re * ref_r.re;
    raw_im_r4   <= raw_mean_r3.im * ref_r.im;
    raw_dot_r5  <= (2 * REF_W + 1)'(raw_re_r4) + (2 * REF_W + 1)'(raw_im_r4);
    raw_mag_r4  <= pair_mag(raw_mean_r3);
    raw_weak_r5 <= raw_mag_r4 < (level_r >> 1);
  end

  // Magnitude of a pair's a correlation, max + min / 2 of the rails
  function automatic logic [CORR_W:0] pair_mag(cplx17_t value);
    logic [CORR_W-1:0] re;
    logic [CORR_W-1:0] im;
    re = value.re[CORR_W-1] ? CORR_W'(-value.re) : CORR_W'(value.re);
    im = value.im[CORR_W-1] ? CORR_W'(-value.im) : CORR_W'(value.im);
    if (re >= im) begin
      pair_mag = (CORR_W + 1)'(re) + (CORR_W + 1)'(im >> 1);
    end else begin
      pair_mag = (CORR_W + 1)'(im) + (CORR_W + 1)'(re >> 1);
    end
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      raw_hit_r2 <= 1'b0;
      raw_hit_r3 <= 1'b0;
      raw_hit_r4 <= 1'b0;
      raw_hit_r5 <= 1'b0;
    end else begin
      // The pair is measured on the two samples from floor(T), hit at the second
      raw_hit_r2 <= raw_armed_r && ((raw_off_r1[0] == SIDX_W'(1)) || (raw_off_r1[1] == SIDX_W'(1))
                                    || (raw_off_r1[2] == SIDX_W'(1)));
      raw_hit_r3 <= raw_hit_r2 && !restart;
      raw_hit_r4 <= raw_hit_r3 && !restart;
      raw_hit_r5 <= raw_hit_r4 && !restart;
    end
  end

  // ===========================================================================
  // Frame state
  // ===========================================================================
  logic         [    WIN_W-1:0] cand_m_r;
  logic                         cand_high_r;
  pair_vals_s                   cand_vals_r;
  logic         [   SIDX_W-1:0] cand_idx_r;
  logic         [   CAND_W-1:0] cand_cnt_r;
  logic         [    POS_W-1:0] pos_r;
  logic                         arm_pending_r;
  logic         [          7:0] pair_num_r;
  logic         [          4:0] ratio2_r;
  logic                         beta0_neg_r;
  logic                         cur_neg_r;
  logic                         prev_neg_r;
  logic         [SFD_PAIRS-2:0] hist_r;
  logic         [SFD_PAIRS-2:0] weak_hist_r;
  logic                         hold_r;
  logic         [          1:0] miss_r;
  logic         [          3:0] upd_r;
  logic                         arm_base_r;
  logic signed  [    POS_W-1:0] adv_r;
  logic                         carry_r;
  logic         [   SIDX_W-1:0] rel_ref_r;
  logic         [          7:0] pair_limit_r;
  logic                         sts_r;
  logic         [   SIDX_W-1:0] sts_end_r;
  mub_tl_s                      tl_r;
  mub_acq_evt_s                 evt_r;
  logic                         fq_clear_r;
  logic                         fq_go_r;
  freq_mode_e                   fq_mode_r;
  logic                         fq_odd_r;
  logic                         fq_flip_r;
  pair_vals_s                   fq_vals_r;
  logic                         trk_arm_r;
  logic         [   SIDX_W-1:0] trk_first_r;
  logic         [          2:0] trk_cap_r;
  logic                         trk_confirm_r;

  // Pair quantities
  logic         [   SIDX_W-1:0] pos_int;
  logic                         pos_half;
  logic                         pair_neg;
  logic                         pair_b_neg;
  logic         [SFD_PAIRS-1:0] hist_nxt;
  logic         [          3:0] agree;
  logic                         sfd_match;
  logic signed  [   FRAC_W+4:0] pos_err;
  logic signed  [    POS_W-1:0] pos_step;
  logic                         in_search;
  logic                         acquiring;
  logic         [    WIN_W+1:0] cand_m_x4;
  logic                         cand_grow;
  logic                         abandon;
  logic                         window_open;
  logic                         cfg_latch_r;
  logic                         frame_end;
  logic                         rel_reached;
  logic signed  [   SIDX_W-1:0] rel_diff;
  ref_t                         ref_nxt;

  assign pos_int    = pos_r[POS_W-1:FRAC_W];
  assign pos_half   = pos_r[FRAC_W-1];
  assign pair_neg   = (pair_num_r >= 8'(EST_PAIR)) && raw_dot_r5[2*REF_W];
  assign pair_b_neg = beta0_neg_r ^ !pair_num_r[0];
  assign hist_nxt   = {hist_r[SFD_PAIRS-2:0], pair_neg};
  // The eight SFD pairs must each keep at least half the track's level, so
  // that the random and weaker correlations of a data section are refused
  assign sfd_match  = (pair_num_r >= 8'(EST_PAIR)) && (agree >= 4'(SFD_MIN_AGREE))
                    && (weak_hist_r == '0) && !raw_weak_r5;
  assign in_search  = state_r inside {ST_IDLE, ST_SEARCH, ST_CAND, ST_CONFIRM};
  assign pos_err    = (FRAC_W + 5)'(i_trk_pos) - (FRAC_W + 5)'(pos_r);
  assign pos_step   = POS_W'(PAIR_SAMPLES) <<< FRAC_W;
  assign rel_diff   = i_smp_idx - rel_ref_r;
  assign rel_reached = !rel_diff[SIDX_W-1];

  // ===========================================================================
  // Detected samples away from the tracked peak
  // ===========================================================================
  // A track on the sidelobes of a stronger preamble, or on a data section
  // that a preamble follows, sees that preamble's a peaks elsewhere in the
  // pair. The frame is then ended at the next pair instead of at the SFD
  // time-out, so the stronger preamble can still be acquired.
  logic signed [SIDX_W-1:0] near_diff;
  logic                     near_c_r;
  logic                     det_c_r;
  logic        [ WIN_W-1:0] m_c_r;
  logic                     own_det_r;
  logic        [ WIN_W-1:0] own_m_r;
  logic                     other_det_r;
  logic        [ WIN_W-1:0] other_m_r;
  logic                     stronger_elsewhere;
  logic                     high_c_r;
  logic                     big_c_r;
  logic                     own_high_r;
  logic                     own_big_r;
  logic                     prev_high_r;
  logic                     stronger_here;

  assign near_diff = best_idx_b2 - pos_int;
  assign stronger_elsewhere = own_det_r && other_det_r
                            && ((WIN_W + 2)'(other_m_r) > {own_m_r, 2'b00});

  // A preamble whose a peak arrives on the tracked peak itself leaves
  // nothing stronger elsewhere. It shows as an own peak over 32 times the
  // threshold after a pair whose own peak stayed under 4 times, a jump that
  // a tracked path does not make, with the AGC's steps followed by the
  // threshold.
  assign stronger_here = own_big_r && !prev_high_r;

  always_ff @(posedge i_clk) begin
    near_c_r <= (near_diff >= -SIDX_W'(NEAR_SAMPLES)) && (near_diff <= SIDX_W'(NEAR_SAMPLES));
    m_c_r    <= best_b2.m;
    high_c_r <= best_b2.high;
    big_c_r  <= best_b2.big;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      det_c_r     <= 1'b0;
      own_det_r   <= 1'b0;
      own_m_r     <= '0;
      other_det_r <= 1'b0;
      other_m_r   <= '0;
      own_high_r  <= 1'b0;
      own_big_r   <= 1'b0;
      prev_high_r <= 1'b1;
    end else begin
      det_c_r <= any_det_b2;

      // Own peak level of the previous pair, the detection's at confirmation
      if (state_r == ST_CONFIRM) begin
        prev_high_r <= cand_high_r;
      end else if (state_r == ST_TRACK && i_trk_done) begin
        prev_high_r <= own_high_r;
      end

      if (state_r != ST_TRACK || i_trk_done) begin
        own_det_r   <= 1'b0;
        own_m_r     <= '0;
        other_det_r <= 1'b0;
        other_m_r   <= '0;
        own_high_r  <= 1'b0;
        own_big_r   <= 1'b0;
      end else if (det_c_r && near_c_r) begin
        own_det_r <= 1'b1;
        if (m_c_r > own_m_r) own_m_r <= m_c_r;
        if (high_c_r) own_high_r <= 1'b1;
        if (big_c_r) own_big_r <= 1'b1;
      end else if (det_c_r) begin
        other_det_r <= 1'b1;
        if (m_c_r > other_m_r) other_m_r <= m_c_r;
      end
    end
  end

  always_comb begin
    agree = '0;
    for (int i = 0; i < SFD_PAIRS; i++) begin
      agree = agree + 4'(hist_nxt[i] == SFD_HIST[i]);
    end
  end

  // Reference phase for the next pair's sign, sign corrected
  always_comb begin
    cplx17_t ca;
    cplx17_t cb;
    ca = i_trk_vals.ca;
    cb = i_trk_vals.cb;
    if (pair_b_neg) begin
      ref_nxt.re = REF_W'(ca.re) - REF_W'(cb.re);
      ref_nxt.im = REF_W'(ca.im) - REF_W'(cb.im);
    end else begin
      ref_nxt.re = REF_W'(ca.re) + REF_W'(cb.re);
      ref_nxt.im = REF_W'(ca.im) + REF_W'(cb.im);
    end
    if (cur_neg_r) begin
      ref_nxt.re = -ref_nxt.re;
      ref_nxt.im = -ref_nxt.im;
    end
  end

  // Restart of the search: reset, abort, commit restart while listening, frame end
  assign frame_end = (state_r == ST_TRACK && raw_hit_r5 && !sfd_match
                      && pair_num_r == pair_limit_r)
                   || (state_r == ST_TRACK && i_fq_reject)
                   || (state_r == ST_TRACK && i_trk_done && !i_trk_found
                       && miss_r == 2'(LOCK_MISSES - 1))
                   || (state_r == ST_TRACK && i_trk_done && (stronger_elsewhere || stronger_here))
                   || (state_r == ST_HDR && i_rxhdr.stop)
                   || (state_r == ST_REL && (i_rxhdr.stop || rel_reached));
  assign cand_m_x4 = {cand_m_r, 2'b00};
  assign cand_grow = any_det_b2 && ((WIN_W + 2)'(best_b2.m) > cand_m_x4);

  // A sample over four times the candidate while its confirmation is
  // pending means the window closed just ahead of the first a peak. The
  // candidate is dropped and a new window opens on that sample, because a
  // weak candidate would otherwise be confirmed by a sidelobe of the next
  // pair. This holds from the clock after the window closes, in which the
  // confirmation is not armed, to the clock of a failed confirmation.
  assign abandon = (state_r == ST_CONFIRM) && cand_grow && !(i_trk_done && i_trk_found);

  // The search resumes in the clock of a failed confirmation itself, so a
  // detected sample there opens the window as in ST_SEARCH. Otherwise a lone
  // crossing in that clock, such as a preamble's first a peak, would be kept
  // only by the look-back and lost without a second crossing.
  assign window_open = i_rx_cmd.arm && any_det_b2
                     && ((state_r == ST_SEARCH)
                         || (state_r == ST_CONFIRM && i_trk_done && !i_trk_found && !cand_grow));

  // An acquisition decided in the clock of rx_cmd.restart wins. The frame
  // takes its settings in the next clock, with tl.frame_start, so it runs
  // on the bank that the restart was for.
  assign acquiring = (state_r == ST_CONFIRM) && i_rx_cmd.arm && i_trk_done && i_trk_found;
  assign restart = i_rx_cmd.abort || (i_rx_cmd.restart && in_search && !acquiring) || frame_end;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r       <= ST_IDLE;
      cand_m_r      <= '0;
      cand_high_r   <= 1'b0;
      cand_vals_r   <= '0;
      cand_idx_r    <= '0;
      cand_cnt_r    <= '0;
      pos_r         <= '0;
      arm_pending_r <= 1'b0;
      pair_num_r    <= '0;
      ratio2_r      <= 5'd16;
      beta0_neg_r   <= 1'b0;
      cur_neg_r     <= 1'b0;
      prev_neg_r    <= 1'b0;
      hist_r        <= '0;
      weak_hist_r   <= '1;
      level_r       <= '0;
      hold_r        <= 1'b0;
      miss_r        <= '0;
      upd_r         <= '0;
      arm_base_r    <= 1'b0;
      adv_r         <= '0;
      carry_r       <= 1'b0;
      rel_ref_r     <= '0;
      pair_limit_r  <= '0;
      sts_r         <= 1'b0;
      sts_end_r     <= '0;
      cfg_latch_r   <= 1'b0;
      for (int lane = 0; lane < LANES; lane++) begin
        raw_base_r[lane] <= '0;
      end
      raw_armed_r   <= 1'b0;
      raw_target_r  <= '0;
      ref_r         <= '0;
      tl_r          <= '0;
      evt_r         <= '0;
      fq_clear_r    <= 1'b1;
      fq_go_r       <= 1'b0;
      fq_mode_r     <= FQ_FIRST;
      fq_odd_r      <= 1'b0;
      fq_flip_r     <= 1'b0;
      fq_vals_r     <= '0;
      trk_arm_r     <= 1'b0;
      trk_first_r   <= '0;
      trk_cap_r     <= '0;
      trk_confirm_r <= 1'b0;
    end else begin
      // One-clock outputs
      tl_r.frame_start <= 1'b0;
      tl_r.pair        <= 1'b0;
      tl_r.est_start   <= 1'b0;
      tl_r.sfd         <= 1'b0;
      tl_r.release_fe  <= 1'b0;
      tl_r.abort       <= 1'b0;
      evt_r            <= '0;
      fq_clear_r       <= 1'b0;
      fq_go_r          <= 1'b0;
      trk_arm_r        <= 1'b0;
      arm_pending_r    <= 1'b0;
      arm_base_r       <= 1'b0;
      upd_r            <= {upd_r[2:0], 1'b0};
      cfg_latch_r      <= 1'b0;

      // Frame settings in the clock of tl.frame_start, where the host may
      // already show the bank of a commit applied in the clock before
      if (cfg_latch_r) begin
        ratio2_r     <= i_carrier_ratio2;
        pair_limit_r <= i_n_rep + 8'(SFD_PAIRS);
        sts_r        <= i_sts_mode;
        case (i_sts_seg)
          2'd0:    sts_end_r <= SIDX_W'(STS_END_1);
          2'd1:    sts_end_r <= SIDX_W'(STS_END_2);
          default: sts_end_r <= SIDX_W'(STS_END_4);
        endcase
      end

      if (restart) begin
        upd_r       <= '0;
        arm_base_r  <= 1'b0;
        state_r     <= ST_IDLE;
        hold_r      <= 1'b0;
        raw_armed_r <= 1'b0;
        fq_clear_r  <= 1'b1;
        if (state_r == ST_TRACK) begin
          tl_r.abort <= 1'b1;
        end
        if (state_r == ST_TRACK && !i_rx_cmd.abort) begin
          evt_r.sfd_timeout <= 1'b1;
        end
        if (state_r == ST_REL || state_r == ST_HDR) begin
          tl_r.release_fe <= !i_rx_cmd.abort;
          evt_r.released  <= !i_rx_cmd.abort;
        end
      end else begin
        case (state_r)

          ST_IDLE: begin
            if (i_rx_cmd.arm && refill_r == '0 && i_thr_valid) begin
              state_r <= ST_SEARCH;
            end
          end

          ST_SEARCH: begin
            if (!i_rx_cmd.arm) begin
              state_r <= ST_IDLE;
            end
          end

          // Largest detected metric of the window after the first crossing.
          // A sample over four times the candidate restarts the window, so a
          // noise crossing just ahead of a strong preamble cannot close the
          // window before the preamble's first a peak.
          ST_CAND: begin
            cand_cnt_r <= cand_cnt_r - 1'b1;
            if (any_det_b2 && best_b2.m > cand_m_r) begin
              cand_m_r    <= best_b2.m;
              cand_high_r <= best_b2.high;
              cand_vals_r <= best_b2.v;
              cand_idx_r  <= best_idx_b2;
            end
            if (cand_grow) cand_cnt_r <= CAND_W'(CAND_CLOCKS);
            if (!i_rx_cmd.arm) begin
              state_r <= ST_IDLE;
            end else if (cand_cnt_r == CAND_W'(1) && !cand_grow) begin
              state_r <= ST_CONFIRM;
              arm_pending_r <= 1'b1;
            end
          end

          ST_CONFIRM: begin
            if (arm_pending_r && !abandon) begin
              fq_go_r       <= 1'b1;
              fq_mode_r     <= FQ_FIRST;
              fq_odd_r      <= 1'b0;
              fq_flip_r     <= 1'b0;
              fq_vals_r     <= cand_vals_r;
              trk_arm_r     <= 1'b1;
              trk_first_r   <= cand_idx_r + SIDX_W'(CONFIRM_LEAD);
              trk_cap_r     <= 3'd3;
              trk_confirm_r <= 1'b1;
            end
            if (!i_rx_cmd.arm) begin
              state_r <= ST_IDLE;
            end else if (abandon) begin
              cand_m_r    <= best_b2.m;
              cand_high_r <= best_b2.high;
              cand_vals_r <= best_b2.v;
              cand_idx_r  <= best_idx_b2;
              cand_cnt_r  <= CAND_W'(CAND_CLOCKS);
              state_r     <= ST_CAND;
            end else if (i_trk_done) begin
              if (!i_trk_found) begin
                state_r <= ST_SEARCH;
              end else begin
                state_r          <= ST_TRACK;
                tl_r.frame_start <= 1'b1;
                evt_r.acquired   <= 1'b1;
                cfg_latch_r      <= 1'b1;
                pair_num_r       <= 8'd1;
                hist_r           <= '0;
                weak_hist_r      <= '1;
                level_r          <= '0;
                miss_r           <= '0;
                cur_neg_r        <= 1'b0;
                prev_neg_r       <= 1'b0;
                beta0_neg_r      <= 1'b0;
                ref_r            <= '0;
                tl_r.pair_num    <= 8'd0;
                tl_r.peak_idx    <= i_trk_pos[POS_W-1:FRAC_W];
                tl_r.peak_frac   <= i_trk_pos[FRAC_W-1-:6];
                tl_r.sign_valid  <= 1'b0;
                tl_r.sign_neg    <= 1'b0;
                tl_r.b_neg       <= 1'b0;
                pos_r            <= i_trk_pos;
                adv_r            <= pos_step;
                upd_r            <= 4'b0100;
                fq_go_r          <= 1'b1;
                fq_mode_r        <= FQ_ACQ;
                fq_odd_r         <= 1'b1;
                fq_flip_r        <= 1'b0;
                fq_vals_r        <= i_trk_vals;
              end
            end
          end

          ST_TRACK: begin
            // Next position in four steps of one adder each, the 50-bit sum in halves
            if (upd_r[1]) begin
              adv_r <= adv_r + pos_step;
            end
            if (upd_r[2]) begin
              {carry_r, pos_r[POS_W/2-1:0]} <= (POS_W / 2 + 1)'(pos_r[POS_W/2-1:0])
                                               + (POS_W / 2 + 1)'(adv_r[POS_W/2-1:0]);
            end
            if (upd_r[3]) begin
              pos_r[POS_W-1:POS_W/2] <= pos_r[POS_W-1:POS_W/2] + adv_r[POS_W-1:POS_W/2]
                                        + (POS_W / 2)'(carry_r);
              arm_pending_r <= 1'b1;
            end

            // Arm both captures for the pair at pos_r
            if (arm_base_r) begin
              raw_armed_r <= 1'b1;
              for (int lane = 0; lane < LANES; lane++) begin
                raw_base_r[lane] <= raw_target_r - SIDX_W'(lane);
              end
            end
            // Pairs are measured from round(T). From floor(T) the later plateau
            // sample is left out when T lies just under a whole sample, and the
            // centroid, which its noise floor pulls toward floor(T), keeps T there.
            if (arm_pending_r) begin
              arm_base_r    <= 1'b1;
              raw_target_r  <= pos_int + SIDX_W'(pos_half);
              trk_arm_r     <= 1'b1;
              trk_first_r   <= pos_int - (pos_half ? SIDX_W'(2) : SIDX_W'(3));
              trk_cap_r     <= 3'd3;
              trk_confirm_r <= 1'b0;
            end

            if (i_fq_fine_done) begin
              beta0_neg_r <= i_fq_beta0_neg;
            end

            // a peak: timeline entry, sign and SFD search
            if (raw_hit_r5) begin
              raw_armed_r     <= 1'b0;
              tl_r.pair       <= 1'b1;
              tl_r.pair_num   <= pair_num_r;
              tl_r.peak_idx   <= pos_int;
              tl_r.peak_frac  <= pos_r[FRAC_W-1-:6];
              tl_r.sign_valid <= pair_num_r >= 8'(EST_PAIR);
              tl_r.sign_neg   <= pair_neg;
              tl_r.b_neg      <= pair_b_neg;
              tl_r.est_start  <= pair_num_r == 8'(EST_PAIR);
              hist_r          <= hist_nxt[SFD_PAIRS-2:0];
              weak_hist_r     <= {weak_hist_r[SFD_PAIRS-3:0], raw_weak_r5};
              // Track level, a running mean over eight pairs
              if (level_r == '0) begin
                level_r <= raw_mag_r4;
              end else begin
                level_r <= level_r + (CORR_W + 1)'((signed'({1'b0, raw_mag_r4}) -
                                                    signed'({1'b0, level_r})) >>> 3);
              end
              cur_neg_r       <= pair_neg;
              if (pair_num_r == 8'(EST_PAIR)) begin
                hold_r <= 1'b1;
              end
              if (sfd_match) begin
                tl_r.sfd        <= 1'b1;
                tl_r.sfd_idx    <= pos_int + SIDX_W'(SFD_OFFSET);
                evt_r.sfd_found <= 1'b1;
                state_r         <= sts_r ? ST_REL : ST_HDR;
                rel_ref_r       <= pos_int + sts_end_r;
              end
            end

            // b peak: position, reference and carrier update for the next pair
            if (i_trk_done) begin
              upd_r <= 4'b0010;
              if (i_trk_found) begin
                adv_r  <= POS_W'(i_fq_drift >>> 9) + POS_W'(pos_err >>> 2);
                miss_r <= '0;
              end else begin
                adv_r  <= POS_W'(i_fq_drift >>> 9);
                miss_r <= miss_r + 2'd1;
              end
              ref_r      <= ref_nxt;
              prev_neg_r <= cur_neg_r;
              pair_num_r <= pair_num_r + 8'd1;
              fq_go_r    <= 1'b1;
              fq_odd_r   <= !pair_num_r[0];
              fq_flip_r  <= cur_neg_r ^ prev_neg_r;
              fq_vals_r  <= i_trk_vals;
              case (pair_num_r)
                8'd1:    fq_mode_r <= FQ_ACQ;
                8'd2:    fq_mode_r <= FQ_LAST;
                8'd3:    fq_mode_r <= FQ_STORE;
                default: fq_mode_r <= FQ_REFINE;
              endcase
            end
          end

          ST_HDR: begin
            if (i_rxhdr.valid) begin
              rel_ref_r <= i_rxhdr.end_idx + SIDX_W'(RELEASE_LEAD);
              state_r   <= ST_REL;
            end
          end

          ST_REL: begin
          end

          default: state_r <= ST_IDLE;

        endcase

        // Window opening, after the case so that it also takes the clock of
        // a failed confirmation. A larger sample of the last LOOK_CLOCKS
        // opens the window at its own clock instead of the first crossing.
        if (window_open) begin
          if (look_wins) begin
            cand_m_r    <= look_m_r;
            cand_high_r <= look_high_r;
            cand_vals_r <= look_vals_r;
            cand_idx_r  <= look_idx_r;
            cand_cnt_r  <= look_left_r;
          end else begin
            cand_m_r    <= best_b2.m;
            cand_high_r <= best_b2.high;
            cand_vals_r <= best_b2.v;
            cand_idx_r  <= best_idx_b2;
            cand_cnt_r  <= CAND_W'(CAND_CLOCKS);
          end
          state_r <= ST_CAND;
        end
      end

      tl_r.freq  <= i_fq_freq;
      tl_r.drift <= i_fq_drift;
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================
  assign o_trk_flush    = restart || abandon || (state_r == ST_TRACK && raw_hit_r5 && sfd_match);
  assign o_trk_arm      = trk_arm_r;
  assign o_trk_first    = trk_first_r;
  assign o_trk_cap_slot = trk_cap_r;
  assign o_trk_confirm  = trk_confirm_r;
  assign o_fq_clear     = fq_clear_r;
  assign o_fq_go        = fq_go_r;
  assign o_fq_mode      = fq_mode_r;
  assign o_fq_odd       = fq_odd_r;
  assign o_fq_flip      = fq_flip_r;
  assign o_fq_vals      = fq_vals_r;
  assign o_ratio2       = ratio2_r;
  assign o_hold         = hold_r;
  assign o_tl           = tl_r;
  assign o_evt          = evt_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  fq_go_idle_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fq_go_r |-> !i_fq_busy || fq_clear_r);

  acquired_with_start_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_evt.acquired == o_tl.frame_start);

  sfd_with_event_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_evt.sfd_found == o_tl.sfd);

  release_with_event_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_evt.released == o_tl.release_fe);

  one_pair_per_clock_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_tl.pair |-> !o_tl.frame_start);

  look_age_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    look_valid_r |-> look_left_r >= CAND_W'(CAND_CLOCKS - LOOK_CLOCKS));

  window_length_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r == ST_CAND |-> cand_cnt_r <= CAND_W'(CAND_CLOCKS));

  est_only_with_pair_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_tl.est_start |-> o_tl.pair);

endmodule
