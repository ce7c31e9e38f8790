// =============================================================================
// mub_sts_fp.sv : STS lag power, first path, fit and result
// =============================================================================

module mub_sts_fp
  import mub_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_clear,

    // Settings, taken in the clock of the last needed sample
    input logic          i_last,
    input mub_sts_ctrl_s i_ctrl,

    // Correlator ring
    input  logic                           i_done,
    input  logic        [STS_ENERGY_W-1:0] i_energy,
    output logic                           o_rotate,
    input  logic signed [   STS_ACC_W-1:0] i_head_re,
    input  logic signed [   STS_ACC_W-1:0] i_head_im,
    output logic                           o_peak_take,

    // Other port's correlator: its energy and its lag at the peak
    input logic    [STS_ENERGY_W-1:0] i_other_energy,
    input cplx22_t                    i_other,

    // Frame values, held from tl.sfd to the result
    input logic                          i_ok,
    input logic        [     SIDX_W-1:0] i_sfd_idx,
    input logic signed [    DRIFT_W-1:0] i_drift,
    input logic        [STS_SEG_MAX-1:0] i_mask,
    input logic        [           15:0] i_ant_delay,
    input logic        [  STS_CTR_W-1:0] i_ctr,
    input logic                          i_ts_seen,
    input logic        [     TIME_W-1:0] i_ts,
    input logic                          i_ts_invalid,
    input logic        [           15:0] i_fp_offset,

    output mub_sts_res_s o_res,
    output logic         o_path,
    output logic         o_other_ok
);

  // ===========================================================================
  // Sizes and constants
  // ===========================================================================
  localparam int RAIL_W = STS_ACC_W - 1;
  localparam int LO_W = 11;
  localparam int HI_W = RAIL_W - LO_W;
  localparam int AMP_W = STS_ACC_W;
  localparam int SLOT_W = $clog2(STS_LAGS);
  localparam int THR_W = STS_ENERGY_W + 8;
  localparam int LOG_W = 9;
  localparam int NUM_W = AMP_W + 6;
  localparam int QUOT_W = 6;
  localparam int FRAC_W = 7;
  localparam int PROD_W = DRIFT_W + 16;
  localparam int MOTION_W = 8;

  localparam logic [SLOT_W-1:0] SLOT_LAST = SLOT_W'(STS_LAGS - 1);
  localparam int FRAC_LIMIT = 32;
  localparam int STS_ALIGN = -32;

  // Pass rule: the preamble first path must lie within the lag window
  localparam logic [15:0] FP_LIMIT = 16'(-64 * STS_LAG_FIRST);

  localparam logic signed [STS_DIFF_W-1:0] DIFF_MAX = {1'b0, {(STS_DIFF_W - 1) {1'b1}}};
  localparam logic signed [STS_DIFF_W-1:0] DIFF_MIN = -DIFF_MAX;

  // Drift motion to the mean chip time, 2^-36 sample per sample to 1/64
  // sample, by the segments of the mask. Segments 0 and 3 alone have the mean
  // of all four.
  localparam logic [15:0] DRIFT_K1 = 16'd6143;
  localparam logic [15:0] DRIFT_K2 = 16'd11263;
  localparam logic [15:0] DRIFT_K4 = 16'd21503;
  localparam logic [15:0] DRIFT_K_SEG1 = 16'd16383;
  localparam int DRIFT_SHIFT = 31;

  typedef enum logic [3:0] {
    F_IDLE,
    F_PASS1,
    F_GAP,
    F_PASS2,
    F_SEARCH,
    F_SETUP,
    F_DIVIDE,
    F_TIME,
    F_TS,
    F_DIFF,
    F_RESULT
  } fp_e;

  fp_e                              state_r;

  // ===========================================================================
  // Settings
  // ===========================================================================
  mub_sts_ctrl_s                    ctrl_r;
  logic          [STS_ENERGY_W-1:0] energy_r;
  logic          [STS_ENERGY_W-1:0] energy_other_r;
  logic          [       THR_W-1:0] thr_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ctrl_r         <= '0;
      energy_r       <= '0;
      energy_other_r <= '0;
      thr_r          <= '0;
    end else begin
      if (i_last) ctrl_r <= i_ctrl;
      // The threshold takes the other port's energy once the quality has read
      // the frame's own
      if (i_done) begin
        energy_r       <= (i_energy == '0) ? STS_ENERGY_W'(1) : i_energy;
        energy_other_r <= (i_other_energy == '0) ? STS_ENERGY_W'(1) : i_other_energy;
      end else if (state_r == F_SETUP) begin
        energy_r <= energy_other_r;
      end
      thr_r <= THR_W'(ctrl_r.thresh) * THR_W'(energy_r);
    end
  end

  // ===========================================================================
  // Ring read-out, two passes of 64 lags
  // ===========================================================================
  logic [SLOT_W-1:0] rot_cnt_r;
  logic              pass2_r;

  logic              read;

  // The ring turns on through the search, so that the peak lag sits at a
  // fixed slot, four behind the head, in the clock in which it is settled.
  // After the search the power pipeline takes the other port's lag at the
  // peak.
  assign read     = (state_r == F_PASS1) || (state_r == F_PASS2);
  assign o_rotate = read || (state_r == F_SEARCH);

  // ---------------------------------------------------------------------------
  // Power and magnitude pipeline
  // ---------------------------------------------------------------------------
  logic                 s1_valid_r;
  logic [   SLOT_W-1:0] s1_slot_r;
  logic [   RAIL_W-1:0] s1_re_r;
  logic [   RAIL_W-1:0] s1_im_r;
  logic                 s2_valid_r;
  logic [   SLOT_W-1:0] s2_slot_r;
  logic [    AMP_W-1:0] s2_mag_r;
  logic [   2*HI_W-1:0] s2_hh_r;
  logic [HI_W+LO_W-1:0] s2_hl_r;
  logic [   2*LO_W-1:0] s2_ll_r;
  logic                 s3_valid_r;
  logic [   SLOT_W-1:0] s3_slot_r;
  logic [    AMP_W-1:0] s3_mag_r;
  logic [STS_POW_W-1:0] s3_pow_r;
  logic [   2*HI_W+1:0] hh_sum;
  logic [HI_W+LO_W+1:0] hl_sum;
  logic [   2*LO_W+1:0] ll_sum;

  function automatic logic [RAIL_W-1:0] magnitude(input logic signed [STS_ACC_W-1:0] value);
    return RAIL_W'(value[STS_ACC_W-1] ? -value : value);
  endfunction

  // Each rail is squared in halves, x = 2^11 h + l, so no stage holds a full
  // 21-bit product
  logic [   2*HI_W-1:0] hh_nxt;
  logic [HI_W+LO_W-1:0] hl_nxt;
  logic [   2*LO_W-1:0] ll_nxt;
  logic [   2*HI_W-1:0] hh_im;
  logic [HI_W+LO_W-1:0] hl_im;
  logic [   2*LO_W-1:0] ll_im;
  logic [   RAIL_W-1:0] rail_max;
  logic [   RAIL_W-1:0] rail_min;
  logic [   RAIL_W-1:0] min_part;

  always_comb begin
    hh_nxt   = (2 * HI_W)'(s1_re_r[RAIL_W-1:LO_W]) * (2 * HI_W)'(s1_re_r[RAIL_W-1:LO_W]);
    hl_nxt   = (HI_W + LO_W)'(s1_re_r[RAIL_W-1:LO_W]) * (HI_W + LO_W)'(s1_re_r[LO_W-1:0]);
    ll_nxt   = (2 * LO_W)'(s1_re_r[LO_W-1:0]) * (2 * LO_W)'(s1_re_r[LO_W-1:0]);
    hh_im    = (2 * HI_W)'(s1_im_r[RAIL_W-1:LO_W]) * (2 * HI_W)'(s1_im_r[RAIL_W-1:LO_W]);
    hl_im    = (HI_W + LO_W)'(s1_im_r[RAIL_W-1:LO_W]) * (HI_W + LO_W)'(s1_im_r[LO_W-1:0]);
    ll_im    = (2 * LO_W)'(s1_im_r[LO_W-1:0]) * (2 * LO_W)'(s1_im_r[LO_W-1:0]);
    rail_max = (s1_re_r > s1_im_r) ? s1_re_r : s1_im_r;
    rail_min = (s1_re_r > s1_im_r) ? s1_im_r : s1_re_r;
    min_part = RAIL_W'(((RAIL_W + 2)'(rail_min) + (RAIL_W + 2)'({rail_min, 1'b0})) >> 3);
  end

  logic [2*HI_W-1:0]    s2_hh_im_r;
  logic [HI_W+LO_W-1:0] s2_hl_im_r;
  logic [2*LO_W-1:0]    s2_ll_im_r;

  assign hh_sum = (2 * HI_W + 2)'(s2_hh_r) + (2 * HI_W + 2)'(s2_hh_im_r);
  assign hl_sum = (HI_W + LO_W + 2)'(s2_hl_r) + (HI_W + LO_W + 2)'(s2_hl_im_r);
  assign ll_sum = (2 * LO_W + 2)'(s2_ll_r) + (2 * LO_W + 2)'(s2_ll_im_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      s1_valid_r <= 1'b0;
      s2_valid_r <= 1'b0;
      s3_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= read;
      s2_valid_r <= s1_valid_r;
      s3_valid_r <= s2_valid_r;
    end
    s1_slot_r <= rot_cnt_r;
    s1_re_r <= magnitude(o_rotate ? i_head_re : i_other.re);
    s1_im_r <= magnitude(o_rotate ? i_head_im : i_other.im);
    s2_slot_r <= s1_slot_r;
    s2_mag_r <= AMP_W'(rail_max) + AMP_W'(min_part);
    s2_hh_r <= hh_nxt;
    s2_hl_r <= hl_nxt;
    s2_ll_r <= ll_nxt;
    s2_hh_im_r <= hh_im;
    s2_hl_im_r <= hl_im;
    s2_ll_im_r <= ll_im;
    s3_slot_r <= s2_slot_r;
    s3_mag_r <= s2_mag_r;
    s3_pow_r   <= (STS_POW_W'(hh_sum) << (2 * LO_W)) + (STS_POW_W'(hl_sum) << (LO_W + 1))
                + STS_POW_W'(ll_sum);
  end

  // ---------------------------------------------------------------------------
  // Largest power and the two thresholds
  // ---------------------------------------------------------------------------
  logic [STS_POW_W-1:0] pmax_r;
  logic [STS_POW_W-1:0] floor_r;
  logic                 over_thr;
  logic                 over;

  assign over_thr = {s3_pow_r, 3'b000} > (STS_POW_W + 3)'(thr_r);
  assign over     = over_thr && (s3_pow_r >= floor_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_done) begin
      pmax_r <= '0;
    end else if (s3_valid_r && !pass2_r && (s3_pow_r > pmax_r)) begin
      pmax_r <= s3_pow_r;
    end
    floor_r <= pmax_r >> ctrl_r.floor_shift;
  end

  // ---------------------------------------------------------------------------
  // First path and its local maximum, in lag order
  // ---------------------------------------------------------------------------
  // t_f is the first lag over both thresholds. t_m is the first lag from t_f
  // with P[t] >= P[t + 1], taken when lag t + 1 arrives, and the second-last
  // lag when none is found.
  logic                 found_r;
  logic                 settled_r;
  logic [   SLOT_W-1:0] peak_r;
  logic [STS_POW_W-1:0] prev_pow_r;
  logic [    AMP_W-1:0] mag1_r;
  logic [    AMP_W-1:0] mag2_r;
  logic [STS_POW_W-1:0] peak_pow_r;
  logic [    AMP_W-1:0] before_r;
  logic [    AMP_W-1:0] centre_r;
  logic [    AMP_W-1:0] after_r;
  logic                 search;
  logic                 settle;

  assign search = s3_valid_r && pass2_r;

  // A first path on the last lag takes the second-last as its peak
  assign settle = (found_r && !settled_r && ((prev_pow_r >= s3_pow_r) || (s3_slot_r == SLOT_LAST)))
                || (!found_r && over && (s3_slot_r == SLOT_LAST));
  assign o_peak_take = search && settle;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_done) begin
      found_r    <= 1'b0;
      settled_r  <= 1'b0;
      peak_r     <= '0;
      prev_pow_r <= '0;
      mag1_r     <= '0;
      mag2_r     <= '0;
      peak_pow_r <= '0;
      before_r   <= '0;
      centre_r   <= '0;
      after_r    <= '0;
    end else if (search) begin
      prev_pow_r <= s3_pow_r;
      mag1_r     <= s3_mag_r;
      mag2_r     <= mag1_r;
      if (!found_r && over) begin
        found_r <= 1'b1;
      end
      if (settle) begin
        settled_r  <= 1'b1;
        peak_r     <= s3_slot_r - 1'b1;
        peak_pow_r <= prev_pow_r;
        before_r   <= mag2_r;
        centre_r   <= mag1_r;
        after_r    <= s3_mag_r;
      end
    end
  end

  // ===========================================================================
  // Fit, quality and time
  // ===========================================================================
  function automatic logic [LOG_W-1:0] log_code(input logic [STS_POW_W-1:0] value);
    logic [5:0] lead;
    lead = '0;
    for (int b = 0; b < STS_POW_W; b++) begin
      if (value[b]) lead = 6'(b);
    end
    return {lead, 3'b000} + LOG_W'(3'({value, 3'b000} >> lead));
  endfunction

  logic        [     LOG_W-1:0] log_peak_r;
  logic        [     LOG_W-1:0] log_energy_r;
  logic        [STS_QUAL_W-1:0] quality;
  logic signed [       LOG_W:0] log_diff;

  assign log_diff = signed'({1'b0, log_peak_r}) - signed'({1'b0, log_energy_r});
  assign quality  = log_diff[LOG_W] ? '0 : STS_QUAL_W'(log_diff);

  // ---------------------------------------------------------------------------
  // Three-point fit, one quotient bit per clock
  // ---------------------------------------------------------------------------
  logic signed [   AMP_W:0] fit_u;
  logic signed [   AMP_W:0] fit_w;
  logic        [ AMP_W-1:0] side_min;
  logic        [ AMP_W-1:0] fit_u_mag;
  logic                     u_neg_r;
  logic                     frac_zero_r;
  logic                     frac_full_r;
  logic        [ NUM_W-1:0] rem_r;
  logic        [ AMP_W-1:0] den_r;
  logic        [QUOT_W-1:0] quot_r;
  logic        [       2:0] bit_r;
  logic        [ NUM_W-1:0] trial;
  logic signed [FRAC_W-1:0] frac;

  assign side_min  = (before_r < after_r) ? before_r : after_r;
  assign fit_u     = signed'({1'b0, after_r}) - signed'({1'b0, before_r});
  assign fit_w     = signed'({1'b0, centre_r}) - signed'({1'b0, side_min});
  assign fit_u_mag = fit_u[AMP_W] ? AMP_W'(-fit_u) : AMP_W'(fit_u);
  assign trial     = NUM_W'(den_r) << bit_r;

  always_comb begin
    logic [FRAC_W-1:0] size;
    if (frac_zero_r) size = '0;
    else if (frac_full_r || (quot_r > QUOT_W'(FRAC_LIMIT))) size = FRAC_W'(FRAC_LIMIT);
    else size = FRAC_W'(quot_r);
    frac = u_neg_r ? -signed'(size) : signed'(size);
  end

  // ---------------------------------------------------------------------------
  // Drift motion, one multiply per frame
  // ---------------------------------------------------------------------------
  logic        [        15:0] drift_k;
  logic signed [  PROD_W-1:0] drift_prod_r;
  logic signed [MOTION_W-1:0] drift_corr_r;
  logic signed [  PROD_W-1:0] drift_round;

  always_comb begin
    case (i_mask)
      4'b0001: drift_k = DRIFT_K1;
      4'b0011: drift_k = DRIFT_K2;
      4'b0010: drift_k = DRIFT_K_SEG1;
      default: drift_k = DRIFT_K4;
    endcase
  end

  assign drift_round = drift_prod_r + PROD_W'(64'd1 << (DRIFT_SHIFT - 1));

  always_ff @(posedge i_clk) begin
    drift_prod_r <= PROD_W'(i_drift) * signed'({1'b0, drift_k});
    drift_corr_r <= MOTION_W'(drift_round >>> DRIFT_SHIFT);
  end

  // ---------------------------------------------------------------------------
  // Time and difference
  // ---------------------------------------------------------------------------
  logic        [    TIME_W-1:0] ts_sts_r;
  logic        [    TIME_W-1:0] raw_diff;
  logic signed [STS_DIFF_W-1:0] diff_r;
  logic        [    SIDX_W-1:0] peak_idx;
  logic signed [      SLOT_W:0] peak_lag;

  assign peak_lag = signed'({1'b0, peak_r}) + (SLOT_W + 1)'(STS_LAG_FIRST);
  assign peak_idx = i_sfd_idx + SIDX_W'(peak_lag);
  assign raw_diff = ts_sts_r - i_ts;

  // ===========================================================================
  // Sequence
  // ===========================================================================
  logic found_path;
  logic fail;

  assign found_path = found_r && settled_r;
  assign fail = !i_ok || !found_path || i_ts_invalid || (i_fp_offset > FP_LIMIT)
              || (diff_r > signed'({1'b0, ctrl_r.tol})) || (diff_r < -signed'({1'b0, ctrl_r.tol}))
              || (quality < ctrl_r.min_qual);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      state_r      <= F_IDLE;
      rot_cnt_r    <= '0;
      pass2_r      <= 1'b0;
      o_res        <= '0;
      o_path       <= 1'b0;
      o_other_ok   <= 1'b0;
      u_neg_r      <= 1'b0;
      frac_zero_r  <= 1'b1;
      frac_full_r  <= 1'b0;
      rem_r        <= '0;
      den_r        <= '0;
      quot_r       <= '0;
      bit_r        <= '0;
      log_peak_r   <= '0;
      log_energy_r <= '0;
      ts_sts_r     <= '0;
      diff_r       <= '0;
    end else begin
      o_res.valid <= 1'b0;

      case (state_r)
        F_IDLE: begin
          if (i_done) begin
            state_r   <= F_PASS1;
            rot_cnt_r <= '0;
            pass2_r   <= 1'b0;
          end
        end

        F_PASS1: begin
          rot_cnt_r <= rot_cnt_r + 1'b1;
          if (rot_cnt_r == SLOT_LAST) state_r <= F_GAP;
        end

        // The largest power is complete when the last lag leaves the pipeline
        F_GAP: begin
          if (s3_valid_r && (s3_slot_r == SLOT_LAST)) begin
            state_r   <= F_PASS2;
            rot_cnt_r <= '0;
            pass2_r   <= 1'b1;
          end
        end

        F_PASS2: begin
          rot_cnt_r <= rot_cnt_r + 1'b1;
          if (rot_cnt_r == SLOT_LAST) state_r <= F_SEARCH;
        end

        F_SEARCH: begin
          if (s3_valid_r && (s3_slot_r == SLOT_LAST)) state_r <= F_SETUP;
        end

        F_SETUP: begin
          state_r      <= F_DIVIDE;
          log_peak_r   <= log_code(peak_pow_r);
          log_energy_r <= log_code(STS_POW_W'(energy_r));
          u_neg_r      <= fit_u[AMP_W];
          frac_zero_r  <= (peak_r == '0) || (fit_w <= 0) || (fit_u == 0);
          frac_full_r  <= (fit_u_mag >= AMP_W'(fit_w));
          rem_r        <= (NUM_W'(fit_u_mag) << 5) + NUM_W'(fit_w[AMP_W-1:1]);
          den_r        <= AMP_W'(fit_w);
          quot_r       <= '0;
          bit_r        <= 3'(QUOT_W - 1);
        end

        // Restoring division, quotient bit 5 first. The quotient stays under
        // 33 because |u| >= w is taken as the limit ahead of it.
        F_DIVIDE: begin
          if (rem_r >= trial) begin
            rem_r         <= rem_r - trial;
            quot_r[bit_r] <= 1'b1;
          end
          if (bit_r == '0) state_r <= F_TIME;
          else bit_r <= bit_r - 1'b1;
        end

        F_TIME: begin
          state_r <= F_TS;
          ts_sts_r <= {peak_idx, 6'b000000} + TIME_W'(frac) - TIME_W'(drift_corr_r)
                    + TIME_W'(STS_ALIGN) - TIME_W'(i_ant_delay);
        end

        F_TS: begin
          if (i_ts_seen) state_r <= F_DIFF;
        end

        F_DIFF: begin
          state_r <= F_RESULT;
          if (signed'(raw_diff) > signed'(TIME_W'(DIFF_MAX))) diff_r <= DIFF_MAX;
          else if (signed'(raw_diff) < signed'(TIME_W'(DIFF_MIN))) diff_r <= DIFF_MIN;
          else diff_r <= STS_DIFF_W'(raw_diff);
        end

        F_RESULT: begin
          state_r       <= F_IDLE;
          o_res.valid   <= 1'b1;
          o_res.fail    <= fail;
          o_res.ctr     <= i_ctr;
          o_res.diff    <= (i_ok && found_path) ? diff_r : '0;
          o_res.quality <= (i_ok && found_path) ? quality : '0;
          o_path        <= found_path;
          o_other_ok    <= found_path && over_thr;
        end

        default: state_r <= F_IDLE;
      endcase
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
  quotient_in_range_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == F_TIME) && !frac_zero_r && !frac_full_r |-> quot_r <= QUOT_W'(FRAC_LIMIT));

  rail_in_range_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rotate |-> (i_head_re != {1'b1, {(STS_ACC_W - 1) {1'b0}}})
              && (i_head_im != {1'b1, {(STS_ACC_W - 1) {1'b0}}}));

  readout_only_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (s1_valid_r || s2_valid_r || s3_valid_r)
    |-> (state_r inside {F_PASS1, F_GAP, F_PASS2, F_SEARCH}));

  done_when_idle_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_done |-> (state_r == F_IDLE));

  mask_known_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_done |-> i_mask inside {4'b0001, 4'b0011, 4'b0010, 4'b1111, 4'b1001});

  // The lag sums 2048 N pair sums whose squares are part of E, so the
  // quality stays under 106 and needs no upper limit
  quality_in_range_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == F_RESULT) |-> log_diff[LOG_W] || (log_diff[LOG_W-1:STS_QUAL_W] == '0));

  other_after_search_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == F_RESULT) |-> !s1_valid_r && !s2_valid_r && !s3_valid_r);

  peak_from_first_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_res.valid && found_path |-> settled_r);

endmodule
