// =============================================================================
// mub_acq.sv : preamble acquisition, carrier offset and frame timeline
// =============================================================================

module mub_acq
  import mub_pkg::*;
  import mub_acq_pkg::*;
(
    input  logic         i_clk,
    input  logic         i_rst_n,
    // Only N_rep, the carrier ratio, the STS settings, the threshold and the
    // sample lanes are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  mub_cfg_s     i_cfg,
    input  mub_live_s    i_live,
    /* verilator lint_on UNUSEDSIGNAL */
    input  mub_rx_cmd_s  i_rx_cmd,
    /* verilator lint_off UNUSEDSIGNAL */
    input  mub_smp_s     i_smp,
    /* verilator lint_on UNUSEDSIGNAL */
    input  mub_rxhdr_s   i_rxhdr,
    output mub_fectl_s   o_fectl,
    output mub_corr_s    o_corr,
    output mub_tl_s      o_tl,
    output mub_acq_evt_s o_evt
);

  // ===========================================================================
  // Correlator
  // ===========================================================================
  logic [SIDX_W-1:0] golay_idx;
  half_t [LANES-1:0] golay_h1;
  half_t [LANES-1:0] golay_h2;
  cplx17_t [LANES-1:0] golay_ca;
  cplx17_t [LANES-1:0] golay_cb;

  mub_acq_golay u_golay (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_idx  (i_smp.idx),
      .i_smp  (i_smp.s),
      .o_idx  (golay_idx),
      .o_h1   (golay_h1),
      .o_h2   (golay_h2),
      .o_ca   (golay_ca),
      .o_cb   (golay_cb)
  );

  // ===========================================================================
  // Detection metric
  // ===========================================================================
  metric_s metric;
  logic    thr_valid;

  mub_acq_metric u_metric (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_det_threshold(i_live.det_threshold),
      .i_smp          (i_smp.s),
      .i_idx          (golay_idx),
      .i_h1           (golay_h1),
      .i_h2           (golay_h2),
      .o_metric       (metric),
      .o_thr_valid    (thr_valid)
  );

  // ===========================================================================
  // Pair windows
  // ===========================================================================
  logic                    trk_flush;
  logic                    trk_arm;
  logic       [SIDX_W-1:0] trk_first;
  logic       [       2:0] trk_cap_slot;
  logic                    trk_confirm;
  logic                    trk_done;
  logic                    trk_found;
  logic       [ POS_W-1:0] trk_pos;
  pair_vals_s              trk_vals;

  mub_acq_track u_track (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_flush   (trk_flush),
      .i_arm     (trk_arm),
      .i_first   (trk_first),
      .i_cap_slot(trk_cap_slot),
      .i_confirm (trk_confirm),
      .i_metric  (metric),
      .o_done    (trk_done),
      .o_found   (trk_found),
      .o_pos     (trk_pos),
      .o_vals    (trk_vals)
  );

  // ===========================================================================
  // Carrier offset
  // ===========================================================================
  logic                      fq_clear;
  logic                      fq_go;
  freq_mode_e                fq_mode;
  logic                      fq_odd;
  logic                      fq_flip;
  pair_vals_s                fq_vals;
  logic        [        4:0] ratio2;
  logic                      fq_busy;
  logic                      fq_fine_done;
  logic                      fq_reject;
  logic                      fq_beta0_neg;
  logic signed [ FREQ_W-1:0] fq_freq;
  logic signed [DRIFT_W-1:0] fq_drift;
  logic                      fq_load;

  mub_acq_freq u_freq (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_clear    (fq_clear),
      .i_go       (fq_go),
      .i_mode     (fq_mode),
      .i_odd      (fq_odd),
      .i_flip     (fq_flip),
      .i_vals     (fq_vals),
      .i_ratio2   (ratio2),
      .o_busy     (fq_busy),
      .o_fine_done(fq_fine_done),
      .o_reject   (fq_reject),
      .o_beta0_neg(fq_beta0_neg),
      .o_freq     (fq_freq),
      .o_drift    (fq_drift),
      .o_load     (fq_load)
  );

  // ===========================================================================
  // Control and timeline
  // ===========================================================================
  logic corr_valid;
  logic hold;

  mub_acq_ctrl u_ctrl (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_n_rep         (i_cfg.n_rep),
      .i_carrier_ratio2(i_cfg.carrier_ratio2),
      .i_sts_mode      (i_cfg.sts_mode),
      .i_sts_seg       (i_cfg.sts_seg),
      .i_rx_cmd        (i_rx_cmd),
      .i_smp_idx       (i_smp.idx),
      .i_rxhdr         (i_rxhdr),
      .i_raw_idx       (golay_idx),
      .i_raw_ca        (golay_ca),
      .i_metric        (metric),
      .i_thr_valid     (thr_valid),
      .o_trk_flush     (trk_flush),
      .o_trk_arm       (trk_arm),
      .o_trk_first     (trk_first),
      .o_trk_cap_slot  (trk_cap_slot),
      .o_trk_confirm   (trk_confirm),
      .i_trk_done      (trk_done),
      .i_trk_found     (trk_found),
      .i_trk_pos       (trk_pos),
      .i_trk_vals      (trk_vals),
      .o_fq_clear      (fq_clear),
      .o_fq_go         (fq_go),
      .o_fq_mode       (fq_mode),
      .o_fq_odd        (fq_odd),
      .o_fq_flip       (fq_flip),
      .o_fq_vals       (fq_vals),
      .o_ratio2        (ratio2),
      .i_fq_busy       (fq_busy),
      .i_fq_fine_done  (fq_fine_done),
      .i_fq_reject     (fq_reject),
      .i_fq_beta0_neg  (fq_beta0_neg),
      .i_fq_freq       (fq_freq),
      .i_fq_drift      (fq_drift),
      .o_corr_valid    (corr_valid),
      .o_hold          (hold),
      .o_tl            (o_tl),
      .o_evt           (o_evt)
  );

  // ===========================================================================
  // Outputs
  // ===========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_corr.valid <= 1'b0;
    end else begin
      o_corr.valid <= corr_valid;
    end
    o_corr.idx <= golay_idx;
    o_corr.ca  <= golay_ca;
    o_corr.cb  <= golay_cb;
  end

  assign o_fectl.nco_load = fq_load;
  assign o_fectl.nco_freq = fq_freq;
  assign o_fectl.hold_dc  = hold;
  assign o_fectl.hold_agc = hold;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  sfd_after_start_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_tl.frame_start |-> !o_tl.sfd && !o_tl.release_fe);

  hold_pair_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_fectl.hold_dc == o_fectl.hold_agc);

endmodule
