// =============================================================================
// mub_fp.sv : first-path search and RX timestamp
// =============================================================================

module mub_fp
  import mub_pkg::*;
  import mub_fp_bias_pkg::*;
(
    input  logic        i_clk,
    input  logic        i_rst_n,
    // Shared structs carry fields for other units
    // verilator lint_off UNUSEDSIGNAL
    input  mub_cfg_s    i_cfg,
    input  mub_live_s   i_live,
    input  mub_rx_cmd_s i_rx_cmd,
    input  mub_tl_s     i_tl,
    input  mub_est_s    i_est,
    // verilator lint_on UNUSEDSIGNAL
    input  mub_win_s    i_win,
    output mub_ts_s     o_ts
);

  localparam int BINS = FP_WIN_BINS + 1;
  localparam int INDEX_W = 8;
  localparam int RATIO_W = 8;
  localparam int SUM_W = MAG_W + 1;
  localparam int THR_W = MAG_W + 4;
  localparam int PAIR_THR_W = THR_W + 2;

  // Threshold floor per estimate pair, graded on spread^2 per pair
  localparam int GATE_LOW = 256;
  localparam int GATE_K = 3584;
  localparam int FLOOR_STEP = 1152;
  localparam int FLOOR_MID = 512;
  localparam int GATE_SPREAD_W = ($clog2(GATE_K * NCIR_MAX + 1) + 1) / 2 + 1;
  localparam int GATE_W = 2 * GATE_SPREAD_W;

  localparam int SPAN_W = 24;
  localparam int PROD_W = DRIFT_W + SPAN_W;
  localparam int RECIP_W = 17;
  localparam int SEG_MEAN = 512;
  localparam int SFD_AFTER = 1026;
  localparam int BASE_OFF = SFD_AFTER - CIR_PEAK_BIN;

  // A correlation peak comes CHIP_MEAN samples of this clock after the mean
  // time of its segment's chips, where the path is seen. That lag does not
  // scale with the clock offset, so the drift span starts at the mean chip
  // time.
  localparam int CHIP_MEAN = 511;
  localparam int SPAN_OFF = SEG_MEAN + CHIP_MEAN + 2;
  localparam int WIDTH_PROD_W = DRIFT_W + 7;
  localparam int WIDTH_SHIFT = 22;
  localparam int SPREAD_W = $bits(SPREAD_TABLE[0][0][0][0]);

  // The interpolation places a path at its plateau point, half a sample after
  // the start of the DAC hold that the device time refers to. The half sample
  // is added to the antenna delay when it is latched, outside the timestamp
  // pipeline.
  localparam int HALF_SAMPLE = TIME_PER_SMP / 2;

  logic abort;
  assign abort = i_rx_cmd.abort || i_tl.abort || i_tl.frame_start;

  // ===========================================================================
  // Frame inputs
  // ===========================================================================
  logic        [           16:0]            ant_delay_r;
  // The summary is kept whole, though the flags go to the back end directly
  // verilator lint_off UNUSEDSIGNAL
  mub_est_s                                 est_r;
  // verilator lint_on UNUSEDSIGNAL
  logic                                     have_est_r;
  logic                                     have_sfd_r;
  logic        [     SIDX_W-1:0]            sfd_idx_r;
  logic signed [    DRIFT_W-1:0]            drift_r;
  logic        [FP_WIN_BINS-1:0][MAG_W-1:0] mag_r;
  logic        [            5:0]            beat_r;
  logic                                     search_start;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ant_delay_r <= '0;
    end else if (i_tl.frame_start) begin
      ant_delay_r <= 17'(i_cfg.ant_sel ? i_cfg.ant_delay1 : i_cfg.ant_delay0) + 17'(HALF_SAMPLE);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || abort) begin
      est_r        <= '0;
      have_est_r   <= 1'b0;
      have_sfd_r   <= 1'b0;
      sfd_idx_r    <= '0;
      drift_r      <= '0;
      beat_r       <= '0;
      search_start <= 1'b0;
    end else begin
      search_start <= 1'b0;
      if (i_est.valid) begin
        est_r      <= i_est;
        have_est_r <= 1'b1;
      end
      if (i_tl.sfd) begin
        have_sfd_r <= 1'b1;
        sfd_idx_r  <= i_tl.sfd_idx;
        drift_r    <= i_tl.drift;
      end
      if (i_win.valid) begin
        beat_r <= i_win.first ? 6'd1 : beat_r + 1'b1;
        if (!i_win.first && (beat_r == 6'(FP_WIN_BINS / LANES))) begin
          search_start <= 1'b1;
        end
      end
    end
  end

  // Window bins, slot 128 (the peak) is taken from the estimate instead
  always_ff @(posedge i_clk) begin
    if (i_win.valid) begin
      for (int lane = 0; lane < LANES; lane++) begin
        for (int slot = 0; slot < FP_WIN_BINS; slot++) begin
          if ((i_win.first && (slot == lane)) ||
              (!i_win.first && (32'(slot) == LANES * 32'(beat_r) + lane))) begin
            mag_r[slot] <= i_win.mag[lane];
          end
        end
      end
    end
  end

  // ===========================================================================
  // Threshold and comparisons, all bins at once
  // ===========================================================================
  logic                             s1_valid_r;
  logic [     THR_W-1:0]            thr_r;
  logic [GATE_SPREAD_W-1:0]         spread_sat;
  logic                             gate_low_r;
  logic                             gate_open_r;
  logic [     THR_W-1:0]            floor_r;
  logic [     THR_W-1:0]            thr_used;
  logic [PAIR_THR_W-1:0]            pair_thr_r;
  logic [   INDEX_W-1:0]            win_low_r;
  // Padded to a power of two so that every index of the neighbour reads is defined
  logic [         255:0][MAG_W-1:0] ext;

  always_comb begin
    for (int slot = 0; slot < FP_WIN_BINS; slot++) begin
      ext[slot] = mag_r[slot];
    end
    ext[FP_WIN_BINS]   = est_r.peak_mag;
    ext[FP_WIN_BINS+1] = est_r.after_mag;
    for (int slot = FP_WIN_BINS + 2; slot < 256; slot++) begin
      ext[slot] = '0;
    end
  end

  // Without noise at the ADC the noise term can fall under the rounding
  // sidelobes of the path, so the floor holds the threshold over them. Light
  // noise removes the tied leading-edge pairs but leaves sidelobe pairs of up
  // to about 1,000 per estimate pair, so a spread over the low limit takes the
  // middle floor. Over the gate limit the floor is dropped so that it cannot
  // hide a weak first path.
  // The gate and floor take two clocks from est_r, which holds from est.valid,
  // well ahead of the last window beat.
  assign spread_sat = (est_r.spread > MAG_W'((1 << GATE_SPREAD_W) - 1)) ? '1 :
                      GATE_SPREAD_W'(est_r.spread);

  always_ff @(posedge i_clk) begin
    gate_low_r  <= GATE_W'(spread_sat) * GATE_W'(spread_sat) >
                   GATE_W'(GATE_LOW) * GATE_W'(est_r.pairs);
    gate_open_r <= GATE_W'(spread_sat) * GATE_W'(spread_sat) >
                   GATE_W'(GATE_K) * GATE_W'(est_r.pairs);

    if (gate_open_r) begin
      floor_r <= '0;
    end else if (gate_low_r) begin
      floor_r <= THR_W'(FLOOR_MID) * THR_W'(est_r.pairs);
    end else begin
      floor_r <= THR_W'(FLOOR_STEP) * THR_W'(est_r.pairs);
    end
  end

  assign thr_used = (floor_r > thr_r) ? floor_r : thr_r;

  // A pair of bins is compared in sum against 9/4 of the threshold. The sum
  // keeps a path whose energy is split over both bins, and the extra quarter
  // holds the rate of noise pairs under that of two bins each over the
  // threshold, at every factor from 2.
  always_ff @(posedge i_clk) begin
    thr_r      <= THR_W'((MAG_W + 8)'(i_live.fp_factor) * (MAG_W + 8)'(est_r.noise) >> 4);
    pair_thr_r <= {thr_used, 1'b0} + PAIR_THR_W'(thr_used >> 2);
    win_low_r  <= INDEX_W'(FP_WIN_BINS) - INDEX_W'(i_live.fp_window);
  end

  logic [  SUM_W-1:0] pair_sum_r   [FP_WIN_BINS];
  logic               peak_above_r;
  logic [   BINS-1:0] falling_r;
  logic               s2_valid_r;
  logic [   BINS-1:0] cand_r;
  logic               s3_valid_r;
  logic [INDEX_W-1:0] win_low2_r;

  always_ff @(posedge i_clk) begin
    for (int slot = 0; slot < FP_WIN_BINS; slot++) begin
      pair_sum_r[slot] <= SUM_W'(ext[slot]) + SUM_W'(ext[slot+1]);
    end
    for (int slot = 0; slot < BINS; slot++) begin
      falling_r[slot] <= ext[slot] >= ext[slot+1];
    end
    peak_above_r <= THR_W'(ext[FP_WIN_BINS]) > thr_used;
    win_low2_r   <= win_low_r;
  end

  // Two adjacent bins over the pair threshold inside the window, or the peak alone
  always_ff @(posedge i_clk) begin
    for (int slot = 0; slot < FP_WIN_BINS; slot++) begin
      cand_r[slot] <= (PAIR_THR_W'(pair_sum_r[slot]) > pair_thr_r)
                      && (INDEX_W'(slot) >= win_low2_r);
    end
    cand_r[FP_WIN_BINS] <= peak_above_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || abort) begin
      s1_valid_r <= 1'b0;
      s2_valid_r <= 1'b0;
      s3_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= search_start;
      s2_valid_r <= s1_valid_r;
      s3_valid_r <= s2_valid_r;
    end
  end

  // ===========================================================================
  // Earliest candidate, then its local maximum
  // ===========================================================================
  logic               first_valid;
  logic               first_found;
  logic [INDEX_W-1:0] first_index;
  logic [   BINS-1:0] falling_d1_r;
  logic [   BINS-1:0] falling_d2_r;
  logic [   BINS-1:0] falling_d3_r;

  mub_fp_first #(
      .WIDTH(BINS)
  ) u_first (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(s3_valid_r),
      .i_bits (cand_r),
      .o_valid(first_valid),
      .o_found(first_found),
      .o_index(first_index)
  );

  always_ff @(posedge i_clk) begin
    falling_d1_r <= falling_r;
    falling_d2_r <= falling_d1_r;
    falling_d3_r <= falling_d2_r;
  end

  logic            s6_valid_r;
  logic            s6_found_r;
  logic [BINS-1:0] local_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || abort) begin
      s6_valid_r <= 1'b0;
    end else begin
      s6_valid_r <= first_valid;
    end
    s6_found_r <= first_found;
    for (int slot = 0; slot < BINS; slot++) begin
      local_r[slot] <= falling_d3_r[slot] && (INDEX_W'(slot) >= first_index);
    end
  end

  logic               max_valid;
  logic               max_found;
  logic [INDEX_W-1:0] max_index;
  logic [        1:0] found_d_r;

  mub_fp_first #(
      .WIDTH(BINS)
  ) u_local (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(s6_valid_r),
      .i_bits (local_r),
      .o_valid(max_valid),
      .o_found(max_found),
      .o_index(max_index)
  );

  always_ff @(posedge i_clk) begin
    found_d_r <= {found_d_r[0], s6_found_r};
  end

  // ===========================================================================
  // Interpolation about the local maximum
  // ===========================================================================
  logic               s9_valid_r;
  logic               s9_found_r;
  logic [INDEX_W-1:0] s9_index_r;
  logic [  MAG_W-1:0] before_r;
  logic [  MAG_W-1:0] after_r;
  logic               s10_valid_r;
  logic               s10_found_r;
  logic [INDEX_W-1:0] s10_index_r;
  logic [  SUM_W-1:0] side_sum_r;
  logic [  SUM_W-1:0] side_after_r;
  logic               ratio_valid;
  logic [RATIO_W-1:0] ratio;
  logic [INDEX_W-1:0] max_index_used;

  // Without a first path the peak stands in, so the neighbours stay in range
  assign max_index_used = (found_d_r[1] && max_found && (max_index != '0) &&
                           (max_index <= INDEX_W'(FP_WIN_BINS))) ?
                          max_index : INDEX_W'(FP_WIN_BINS);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || abort) begin
      s9_valid_r  <= 1'b0;
      s10_valid_r <= 1'b0;
    end else begin
      s9_valid_r  <= max_valid;
      s10_valid_r <= s9_valid_r;
    end
    s9_found_r   <= found_d_r[1] && max_found && (max_index != '0);
    s9_index_r   <= max_index_used;
    before_r     <= ext[max_index_used-1'b1];
    after_r      <= ext[max_index_used+1'b1];
    s10_found_r  <= s9_found_r;
    s10_index_r  <= s9_index_r;
    side_sum_r   <= SUM_W'(before_r) + SUM_W'(after_r);
    side_after_r <= SUM_W'(after_r);
  end

  mub_fp_div #(
      .WIDTH (SUM_W),
      .QUOT_W(RATIO_W)
  ) u_div (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(s10_valid_r),
      .i_num  (side_after_r),
      .i_den  (side_sum_r),
      .o_valid(ratio_valid),
      .o_quot (ratio)
  );

  logic [RATIO_W:1]              zero_d_r;
  logic [RATIO_W:1]              found_dd_r;
  logic [RATIO_W:1][INDEX_W-1:0] index_d_r;

  always_ff @(posedge i_clk) begin
    zero_d_r[1]   <= (side_sum_r == '0);
    found_dd_r[1] <= s10_found_r;
    index_d_r[1]  <= s10_index_r;
    for (int stage = 2; stage <= RATIO_W; stage++) begin
      zero_d_r[stage]   <= zero_d_r[stage-1];
      found_dd_r[stage] <= found_dd_r[stage-1];
      index_d_r[stage]  <= index_d_r[stage-1];
    end
  end

  // A bin with no energy on either side gives no ratio, so the midpoint is used
  logic               res_valid_r;
  logic               res_found_r;
  logic [       15:0] fp_offset_r;
  logic [RATIO_W-1:0] ratio_used;

  assign ratio_used = zero_d_r[RATIO_W] ? RATIO_W'(1 << (RATIO_W - 1)) : ratio;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || abort) begin
      res_valid_r <= 1'b0;
    end else begin
      res_valid_r <= ratio_valid;
    end
    res_found_r <= found_dd_r[RATIO_W];
    fp_offset_r <= {2'b00, 7'(INDEX_W'(FP_WIN_BINS) - index_d_r[RATIO_W]), 6'b000000} +
                   16'(BIAS_TABLE[ratio_used]);
  end

  // ===========================================================================
  // Timestamp assembly
  // ===========================================================================
  logic        have_result_r;
  logic        found_r;
  logic [15:0] offset_r;
  logic        assemble;
  logic [ 6:0] asm_valid_r;
  logic        ts_sent_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || abort) begin
      have_result_r <= 1'b0;
      found_r       <= 1'b0;
      offset_r      <= '0;
    end else if (res_valid_r) begin
      have_result_r <= 1'b1;
      found_r       <= res_found_r;
      offset_r      <= fp_offset_r;
    end else if (i_est.valid && (i_est.pairs == '0)) begin
      have_result_r <= 1'b1;
      found_r       <= 1'b0;
    end
  end

  assign assemble = have_result_r && have_sfd_r && have_est_r && !ts_sent_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || abort) begin
      ts_sent_r   <= 1'b0;
      asm_valid_r <= '0;
    end else begin
      if (assemble) begin
        ts_sent_r <= 1'b1;
      end
      asm_valid_r <= {asm_valid_r[5:0], assemble};
    end
  end

  // Stage 1: whole pairs from the estimate start to the SFD reference
  logic        [        10:0] last_pair_r;
  logic        [        15:0] pairs_span_r;
  logic        [ DRIFT_W-1:0] drift_mag;
  logic        [WIDTH_PROD_W-1:0] width_prod_r;

  // Stage 2
  logic signed [  SPAN_W-1:0] span_r;
  logic        [  SIDX_W-1:0] base_a_r;
  logic        [ RECIP_W-1:0] recip;
  logic        [ RECIP_W-1:0] recip_r;
  logic        [WIDTH_PROD_W-WIDTH_SHIFT:0] width_r;
  logic                       spread_ok_r;

  // Stage 3
  logic signed [  PROD_W-1:0] drift_lo_r;
  logic signed [  PROD_W-1:0] drift_hi_r;
  logic        [  SIDX_W-1:0] base_b_r;
  logic signed [RECIP_W+12:0] step_prod_r;

  // Stage 4
  logic signed [  PROD_W-1:0] drift_prod_r;
  logic signed [        19:0] step_mean_r;
  logic        [  SIDX_W-1:0] base_c_r;

  // Stage 5
  logic signed [        19:0] drift_term_r;
  logic        [  TIME_W-1:0] time_a_r;
  logic        [        19:0] step_mag;
  logic        [         1:0] share;
  logic                       spread_use;
  logic        [         3:0] width_index;
  logic signed [SPREAD_W-1:0] spread_r;

  // Stage 6
  logic        [  TIME_W-1:0] time_b_r;
  logic signed [        20:0] corr_r;

  // Stage 7
  logic        [  TIME_W-1:0] time_c_r;

  // Reciprocal of the folded group count, round(2^16 / G)
  always_comb begin
    recip = '0;
    for (int groups = 1; groups <= NCIR_MAX / 2; groups++) begin
      if (est_r.pairs[6:1] == 6'(groups)) begin
        recip = RECIP_W'((65536 + groups / 2) / groups);
      end
    end
  end

  // Spread of the path over the estimate: width |drift| N_cir in 1/8 sample,
  // and the share of groups moved back by a bin step, in quarters, from the
  // mean bin offset. Several steps within the estimate take no correction.
  assign drift_mag   = drift_r[DRIFT_W-1] ? DRIFT_W'(-drift_r) : DRIFT_W'(drift_r);
  assign step_mag    = step_mean_r[19] ? 20'(-step_mean_r) : 20'(step_mean_r);
  assign share       = ((step_mean_r == '0) || (step_mean_r[19] == drift_r[DRIFT_W-1])) ?
                       2'((step_mag + 20'd8) >> 4) : 2'd0;
  assign spread_use  = spread_ok_r && (width_r < (WIDTH_PROD_W - WIDTH_SHIFT + 1)'(SPREAD_WIDTHS));
  assign width_index = spread_use ? width_r[3:0] : 4'd0;

  always_ff @(posedge i_clk) begin
    width_prod_r <= WIDTH_PROD_W'(drift_mag) * WIDTH_PROD_W'(est_r.pairs);

    width_r      <= (WIDTH_PROD_W - WIDTH_SHIFT + 1)'(
        (width_prod_r + WIDTH_PROD_W'(1 << (WIDTH_SHIFT - 1))) >> WIDTH_SHIFT);
    spread_ok_r  <= (drift_r != '0) && (est_r.step_sum >= -8'sd1) && (est_r.step_sum <= 8'sd1);

    spread_r     <= spread_use ? SPREAD_TABLE[drift_r[DRIFT_W-1]][width_index][share][offset_r[5:1]] :
                    '0;
  end

  always_ff @(posedge i_clk) begin
    last_pair_r  <= 11'((sfd_idx_r - est_r.anchor - SIDX_W'(2)) >> 11);
    pairs_span_r <= 16'(est_r.pairs - 1'b1) << 10;

    span_r       <= SPAN_W'({last_pair_r, 11'b0}) - SPAN_W'(pairs_span_r) + SPAN_W'(SPAN_OFF);
    base_a_r     <= est_r.anchor + SIDX_W'({last_pair_r, 11'b0});
    recip_r      <= recip;

    drift_lo_r   <= PROD_W'(drift_r) * PROD_W'({1'b0, span_r[11:0]});
    drift_hi_r   <= PROD_W'(drift_r) * PROD_W'($signed(span_r[SPAN_W-1:12]));
    base_b_r     <= base_a_r + SIDX_W'(BASE_OFF) + SIDX_W'(est_r.peak_bin);
    step_prod_r  <= (RECIP_W + 13)'(est_r.step_acc) * (RECIP_W + 13)'({1'b0, recip_r});

    drift_prod_r <= (drift_hi_r <<< 12) + drift_lo_r;
    step_mean_r  <= 20'((step_prod_r + (RECIP_W + 13)'(512)) >>> 10);
    base_c_r     <= base_b_r;

    drift_term_r <= 20'((drift_prod_r + PROD_W'(64'sd1 <<< 29)) >>> 30);
    time_a_r     <= {base_c_r, 6'b000000} - TIME_W'(offset_r);

    time_b_r     <= time_a_r + TIME_W'(step_mean_r);
    corr_r       <= 21'(drift_term_r) - 21'(ant_delay_r) + 21'(spread_r);

    time_c_r     <= time_b_r + TIME_W'(corr_r);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || abort) begin
      o_ts <= '0;
    end else begin
      o_ts.valid <= asm_valid_r[6];
      if (asm_valid_r[6]) begin
        o_ts.invalid   <= !found_r || est_r.empty || (est_r.pairs == '0);
        o_ts.ts        <= found_r ? time_c_r : '0;
        o_ts.fp_offset <= found_r ? offset_r : '0;
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
  ts_once_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ts.valid |=> !o_ts.valid);

  local_found_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) max_valid && found_d_r[1] |-> max_found);

  // The gate and floor need est_r two clocks ahead of the pair threshold
  floor_settled_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || abort)
    search_start |-> $past(have_est_r, 2) && (est_r == $past(est_r, 1)) && (est_r == $past(est_r, 2)));

endmodule
