// =============================================================================
// mub_sts.sv : STS receive check
// =============================================================================

module mub_sts
  import mub_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Only the STS settings and antenna delays of the bank are read
    /* verilator lint_off UNUSEDSIGNAL */
    input mub_cfg_s      i_cfg,
    input mub_rx_cmd_s   i_rx_cmd,
    input mub_sts_key_s  i_sts,
    /* verilator lint_on UNUSEDSIGNAL */
    input mub_sts_ctrl_s i_sts_ctrl,
    input mub_smp_s      i_smp,
    /* verilator lint_off UNUSEDSIGNAL */
    input mub_tl_s       i_tl,
    input mub_ts_s       i_ts,
    /* verilator lint_on UNUSEDSIGNAL */

    output mub_sts_res_s o_res,
    output mub_aoa_lag_s o_lag
);

  // ===========================================================================
  // Frame control
  // ===========================================================================
  // A frame is dropped at an abort and at the start of the next one
  logic                        clear;
  logic                        frame_r;
  logic                        sfd_seen_r;
  logic        [          1:0] seg_r;
  logic                        aoa_r;
  logic                        ant_r;
  logic                        ok_r;
  logic        [STS_CTR_W-1:0] ctr_r;
  logic        [         15:0] ant_delay_r;
  logic        [   SIDX_W-1:0] sfd_idx_r;
  logic signed [  DRIFT_W-1:0] drift_r;
  logic                        ts_seen_r;
  logic        [   TIME_W-1:0] ts_r;
  logic                        ts_invalid_r;
  logic        [         15:0] fp_offset_r;
  logic                        start;

  assign clear = i_rx_cmd.abort || i_tl.abort || i_tl.frame_start;
  assign start = i_tl.sfd && frame_r && !sfd_seen_r && !clear;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      frame_r      <= 1'b0;
      sfd_seen_r   <= 1'b0;
      seg_r        <= '0;
      aoa_r        <= 1'b0;
      ant_r        <= 1'b0;
      ok_r         <= 1'b0;
      ctr_r        <= '0;
      ant_delay_r  <= '0;
      sfd_idx_r    <= '0;
      drift_r      <= '0;
      ts_seen_r    <= 1'b0;
      ts_r         <= '0;
      ts_invalid_r <= 1'b0;
      fp_offset_r  <= '0;
    end else begin
      if (i_tl.frame_start) begin
        frame_r     <= i_cfg.sts_mode && !i_rx_cmd.abort;
        seg_r       <= i_cfg.sts_seg;
        aoa_r       <= i_cfg.aoa_mode;
        ant_r       <= i_cfg.ant_sel;
        ok_r        <= i_sts.ok;
        ctr_r       <= i_sts.v[STS_CTR_W-1:0];
        ant_delay_r <= i_cfg.ant_sel ? i_cfg.ant_delay1 : i_cfg.ant_delay0;
      end else if (clear) begin
        frame_r <= 1'b0;
      end
      if (clear) begin
        sfd_seen_r <= 1'b0;
        ts_seen_r  <= 1'b0;
      end

      if (start) begin
        sfd_seen_r <= 1'b1;
        sfd_idx_r  <= i_tl.sfd_idx;
        drift_r    <= i_tl.drift;
      end

      // The timestamp always follows the SFD of its frame
      if (i_ts.valid && sfd_seen_r && !ts_seen_r && !clear) begin
        ts_seen_r    <= 1'b1;
        ts_r         <= i_ts.ts;
        ts_invalid_r <= i_ts.invalid;
        fp_offset_r  <= i_ts.fp_offset;
      end
    end
  end

  // ===========================================================================
  // Chip generator
  // ===========================================================================
  logic       gen_start;
  logic       gen_stop;
  logic [1:0] chip_valid;
  logic [1:0] chip;
  logic [1:0] take;
  logic       underrun;
  // The generator's busy flag is not needed on receive
  /* verilator lint_off UNUSEDSIGNAL */
  logic       gen_busy;
  /* verilator lint_on UNUSEDSIGNAL */

  assign gen_stop  = i_rx_cmd.abort || i_tl.abort || (i_tl.frame_start && !i_cfg.sts_mode);
  assign gen_start = i_tl.frame_start && i_cfg.sts_mode && !gen_stop;

  mub_sts_gen u_gen (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_start   (gen_start),
      .i_stop    (gen_stop),
      .i_sts     (i_sts),
      .i_seg     (i_cfg.sts_seg),
      .o_valid   (chip_valid),
      .o_chip    (chip),
      .i_take    (take),
      .o_underrun(underrun),
      .o_busy    (gen_busy)
  );

  // ===========================================================================
  // Segment masks
  // ===========================================================================
  // Instance R sums the segments on the frame's port and instance O those on
  // the other port, which only an AoA frame of two or four segments has
  logic [STS_SEG_MAX-1:0] mask_ref;
  logic [STS_SEG_MAX-1:0] mask_other;

  always_comb begin
    case (seg_r)
      2'd0: begin
        mask_ref   = 4'b0001;
        mask_other = 4'b0000;
      end
      2'd1: begin
        mask_ref   = aoa_r ? 4'b0010 : 4'b0011;
        mask_other = aoa_r ? 4'b0001 : 4'b0000;
      end
      default: begin
        mask_ref   = aoa_r ? 4'b1001 : 4'b1111;
        mask_other = aoa_r ? 4'b0110 : 4'b0000;
      end
    endcase
  end

  // ===========================================================================
  // Correlators
  // ===========================================================================
  // The peak lag is settled four rotations after it was at the head of the
  // ring, so both rings are read at that slot
  localparam int PEAK_TAP = STS_LAGS - 4;

  logic                           last;
  logic                           done;
  logic        [STS_ENERGY_W-1:0] energy;
  logic                           rotate;
  logic signed [   STS_ACC_W-1:0] head_re;
  logic signed [   STS_ACC_W-1:0] head_im;
  cplx22_t                        tap_ref;
  logic        [             1:0] take_other;
  logic                           done_other;
  logic        [STS_ENERGY_W-1:0] energy_other;
  cplx22_t                        tap_other;
  // Instance O is read at its tap only, and its frame timing is instance R's
  /* verilator lint_off UNUSEDSIGNAL */
  logic                           last_other;
  logic signed [   STS_ACC_W-1:0] head_other_re;
  logic signed [   STS_ACC_W-1:0] head_other_im;
  /* verilator lint_on UNUSEDSIGNAL */

  mub_sts_corr #(
      .TAP_SLOT(PEAK_TAP)
  ) u_corr_ref (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_clear     (clear),
      .i_start     (start),
      .i_sfd_idx   (i_tl.sfd_idx),
      .i_seg       (seg_r),
      .i_mask      (mask_ref),
      .i_smp       (i_smp),
      .i_chip_valid(chip_valid),
      .i_chip      (chip),
      .o_take      (take),
      .o_last      (last),
      .o_done      (done),
      .o_energy    (energy),
      .i_rotate    (rotate),
      .o_head_re   (head_re),
      .o_head_im   (head_im),
      .o_tap       (tap_ref)
  );

  mub_sts_corr #(
      .TAP_SLOT(PEAK_TAP)
  ) u_corr_other (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_clear     (clear),
      .i_start     (start),
      .i_sfd_idx   (i_tl.sfd_idx),
      .i_seg       (seg_r),
      .i_mask      (mask_other),
      .i_smp       (i_smp),
      .i_chip_valid(chip_valid),
      .i_chip      (chip),
      .o_take      (take_other),
      .o_last      (last_other),
      .o_done      (done_other),
      .o_energy    (energy_other),
      .i_rotate    (rotate),
      .o_head_re   (head_other_re),
      .o_head_im   (head_other_im),
      .o_tap       (tap_other)
  );

  // ===========================================================================
  // First path and result
  // ===========================================================================
  mub_sts_res_s fp_res;
  logic         peak_take;
  logic         path;
  logic         other_ok;
  cplx22_t      lag_ref_r;
  cplx22_t      lag_other_r;

  mub_sts_fp u_fp (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_clear       (clear),
      .i_last        (last),
      .i_ctrl        (i_sts_ctrl),
      .i_done        (done),
      .i_energy      (energy),
      .o_rotate      (rotate),
      .i_head_re     (head_re),
      .i_head_im     (head_im),
      .o_peak_take   (peak_take),
      .i_other_energy(energy_other),
      .i_other       (lag_other_r),
      .i_ok          (ok_r),
      .i_sfd_idx     (sfd_idx_r),
      .i_drift       (drift_r),
      .i_mask        (mask_ref),
      .i_ant_delay   (ant_delay_r),
      .i_ctr         (ctr_r),
      .i_ts_seen     (ts_seen_r),
      .i_ts          (ts_r),
      .i_ts_invalid  (ts_invalid_r),
      .i_fp_offset   (fp_offset_r),
      .o_res         (fp_res),
      .o_path        (path),
      .o_other_ok    (other_ok)
  );

  // A frame whose chips ran short fails, since its correlation is not that of
  // the sequence
  always_comb begin
    o_res       = fp_res;
    o_res.valid = fp_res.valid && !clear;
    o_res.fail  = fp_res.fail || underrun;
  end

  // ===========================================================================
  // Lag values at the peak
  // ===========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || start) begin
      lag_ref_r   <= '0;
      lag_other_r <= '0;
    end else if (peak_take) begin
      lag_ref_r   <= tap_ref;
      lag_other_r <= tap_other;
    end
  end

  always_comb begin
    o_lag.valid    = o_res.valid;
    o_lag.path     = path;
    o_lag.other_ok = other_ok;
    o_lag.port0    = ant_r ? lag_other_r : lag_ref_r;
    o_lag.port1    = ant_r ? lag_ref_r : lag_other_r;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
  no_result_at_clear_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) clear |-> !o_res.valid);

  chips_in_time_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !underrun);

  takes_equal_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take_other == take);

  done_equal_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) done_other == done);

  result_after_ts_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_res.valid |-> ts_seen_r);

endmodule
