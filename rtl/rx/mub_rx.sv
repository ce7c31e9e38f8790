// =============================================================================
// mub_rx.sv : receive back end, symbols to AXI4-Stream packets
// =============================================================================

module mub_rx
  import mub_pkg::*;
  import mub_rx_pkg::*;
(
    input  logic               i_clk,
    input  logic               i_rst_n,
    // Shared structs carry fields for other units
    /* verilator lint_off UNUSEDSIGNAL */
    input  mub_cfg_s           i_cfg,
    input  mub_rx_cmd_s        i_rx_cmd,
    input  mub_tl_s            i_tl,
    input  mub_est_s           i_est,
    /* verilator lint_on UNUSEDSIGNAL */
    input  mub_ts_s            i_ts,
    input  mub_sym_s           i_sym,
    input  logic [STS_CTR_W-1:0] i_sts_ctr,
    // The counter value comes from the frame's own copy
    /* verilator lint_off UNUSEDSIGNAL */
    input  mub_sts_res_s       i_sts_res,
    /* verilator lint_on UNUSEDSIGNAL */
    input  mub_aoa_res_s       i_aoa,
    output mub_rxhdr_s         o_rxhdr,
    output mub_rx_evt_s        o_evt,
    output mub_rx_sts_s        o_sts,
    output mub_aoa_res_s       o_aoa,
    output logic               o_rx_tvalid,
    input  logic               i_rx_tready,
    output logic        [31:0] o_rx_tdata,
    output logic        [ 3:0] o_rx_tkeep,
    output logic               o_rx_tlast,
    output logic               o_rx_tuser
);

  typedef enum logic [1:0] {
    D_IDLE = 2'd0,
    D_RUN  = 2'd1,
    D_END  = 2'd2,
    D_STS  = 2'd3
  } dec_e;

  // ===========================================================================
  // Unit signals
  // ===========================================================================
  dec_e                    dec_r;
  frame_ctx_s              acq_ctx_r;
  // The decode copy is valid while the decoder runs, so its own flag is unused
  /* verilator lint_off UNUSEDSIGNAL */
  frame_ctx_s              dec_ctx_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                    dec_resv_r;
  logic       [SIDX_W-1:0] sfd_idx_r;
  logic                    promote_pend_r;
  logic       [SIDX_W-1:0] promote_idx_r;
  logic                    close_pend_r;
  trailer_s                close_tr_r;
  logic       [QSUM_W-1:0] close_qnum_r;
  logic       [QDEN_W-1:0] close_qden_r;

  dsym_s                   dsym;
  dbit_s                   dbit;
  logic                    overrun;
  logic                    phy_done;
  logic                    hdr_known;
  logic       [       2:0] n_h;
  logic       [       2:0] rate;
  logic       [       4:0] mhr_len;
  logic       [      13:0] payload_len;
  logic       [SIDX_W-1:0] end_idx;
  logic                    hdr_ok;
  logic                    hdr_err;
  logic                    hdr_invalid;
  logic                    hcs_err;
  logic                    crc_err;
  logic                    frame_end;
  logic                    oct_valid;
  logic       [       7:0] oct;
  logic                    oct_idle;
  logic       [QSUM_W-1:0] qnum;
  logic       [QDEN_W-1:0] qden;
  logic                    can_reserve;
  logic                    close_ready;
  logic                    buf_cut;
  logic                    buf_done;
  logic       [       7:0] buf_done_gen;
  // Only the STS fields of the closed trailer are reported
  /* verilator lint_off UNUSEDSIGNAL */
  trailer_s                buf_done_tr;
  /* verilator lint_on UNUSEDSIGNAL */

  // ===========================================================================
  // Frame control
  // ===========================================================================
  logic                    abort;
  logic                    forced;
  logic                    close_now;
  logic                    close_aborted;
  logic                    promote_req;
  logic                    promote;
  logic       [SIDX_W-1:0] promote_idx;
  logic                    dec_clear;
  frame_ctx_s              new_ctx;
  trailer_s                trailer;
  logic       [      15:0] flags;
  mub_aoa_res_s            aoa;

  assign abort = i_rx_cmd.abort;

  // An SFD while the previous frame still decodes closes that frame as aborted
  assign forced = i_tl.sfd && (dec_r != D_IDLE) && !abort;
  // An STS frame closes when both its timestamp and its STS result are in
  assign close_now   = (dec_r != D_IDLE)
                     && (abort || forced || hdr_err || ((dec_r == D_END) && oct_idle)
                         || ((dec_r == D_STS) && dec_ctx_r.ts_seen && dec_ctx_r.sts_seen));
  assign close_aborted = abort || forced;

  assign promote_req = (i_tl.sfd || promote_pend_r) && !abort;
  assign promote     = promote_req && ((dec_r == D_IDLE) || close_now) && !close_pend_r
                     && !(close_now && dec_resv_r);
  assign promote_idx = i_tl.sfd ? i_tl.sfd_idx : promote_idx_r;
  assign dec_clear = close_now || promote || abort;

  always_comb begin
    new_ctx = acq_ctx_r;
    if (!acq_ctx_r.valid) begin
      new_ctx           = '0;
      new_ctx.gen       = i_cfg.gen;
      new_ctx.ant_sel   = i_cfg.ant_sel;
      new_ctx.sts       = i_cfg.sts_mode;
      new_ctx.sts_ctr   = i_sts_ctr;
      new_ctx.aoa.frame = i_cfg.sts_mode && i_cfg.aoa_mode;
    end
    new_ctx.valid = 1'b1;
  end

  // Only an AoA frame takes the AoA fields of its result. One closed early
  // has no usable angle, even when its result was in.
  always_comb begin
    aoa       = '0;
    aoa.frame = dec_ctx_r.aoa.frame;
    if (dec_ctx_r.aoa.frame) begin
      if (dec_ctx_r.sts_seen && !close_aborted) begin
        aoa = dec_ctx_r.aoa;
      end else begin
        aoa.invalid = 1'b1;
      end
    end
  end

  always_comb begin
    flags                   = '0;
    flags[FLAG_HCS_ERR]     = hcs_err;
    flags[FLAG_CRC_ERR]     = crc_err && !close_aborted;
    flags[FLAG_HDR_INVALID] = hdr_invalid;
    flags[FLAG_ABORTED]     = close_aborted;
    flags[FLAG_SHORT_EST]   = dec_ctx_r.short_est;
    flags[FLAG_TS_INVALID]  = !dec_ctx_r.ts_seen || dec_ctx_r.ts_invalid;
    flags[FLAG_STS_FAIL]    = dec_ctx_r.sts && (!dec_ctx_r.sts_seen || dec_ctx_r.sts_fail);
    flags[FLAG_AOA_INVALID] = aoa.invalid;
  end

  always_comb begin
    trailer             = '0;
    trailer.ts          = dec_ctx_r.ts;
    trailer.gen         = dec_ctx_r.gen;
    trailer.rate        = rate;
    trailer.ant_sel     = dec_ctx_r.ant_sel;
    trailer.flags       = flags;
    trailer.mhr_len     = mhr_len;
    trailer.payload_len = payload_len;
    trailer.fp_offset   = dec_ctx_r.fp_offset;
    trailer.sts         = dec_ctx_r.sts;
    trailer.sts_ctr     = dec_ctx_r.sts_ctr;
    trailer.aoa         = aoa;
    if (dec_ctx_r.sts) begin
      trailer.rate        = '0;
      trailer.mhr_len     = '0;
      trailer.payload_len = '0;
    end
    if (dec_ctx_r.sts && dec_ctx_r.sts_seen) begin
      trailer.sts_diff = dec_ctx_r.sts_diff;
      trailer.sts_qual = dec_ctx_r.sts_qual;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dec_r          <= D_IDLE;
      acq_ctx_r      <= '0;
      dec_ctx_r      <= '0;
      dec_resv_r     <= 1'b0;
      sfd_idx_r      <= '0;
      promote_pend_r <= 1'b0;
      promote_idx_r  <= '0;
      close_pend_r   <= 1'b0;
      close_tr_r     <= '0;
      close_qnum_r   <= '0;
      close_qden_r   <= '0;
    end else begin
      // Settings of the frame being acquired
      if (i_tl.frame_start) begin
        acq_ctx_r           <= '0;
        acq_ctx_r.valid     <= 1'b1;
        acq_ctx_r.gen       <= i_cfg.gen;
        acq_ctx_r.ant_sel   <= i_cfg.ant_sel;
        acq_ctx_r.sts       <= i_cfg.sts_mode;
        acq_ctx_r.sts_ctr   <= i_sts_ctr;
        acq_ctx_r.aoa.frame <= i_cfg.sts_mode && i_cfg.aoa_mode;
      end else if (i_tl.abort || abort) begin
        acq_ctx_r.valid <= 1'b0;
      end

      // Estimate flag and timestamp
      // An estimate can follow an early SFD. A timestamp always follows the SFD
      // of its frame, so it goes to the decode copy only.
      if (i_est.valid) begin
        if (acq_ctx_r.valid && !i_tl.frame_start) begin
          acq_ctx_r.est_seen  <= 1'b1;
          acq_ctx_r.short_est <= i_est.short_est;
        end else if ((dec_r != D_IDLE) && !dec_ctx_r.est_seen) begin
          dec_ctx_r.est_seen  <= 1'b1;
          dec_ctx_r.short_est <= i_est.short_est;
        end
      end
      if (i_ts.valid) begin
        if ((dec_r != D_IDLE) && !dec_ctx_r.ts_seen) begin
          dec_ctx_r.ts_seen    <= 1'b1;
          dec_ctx_r.ts         <= i_ts.ts;
          dec_ctx_r.ts_invalid <= i_ts.invalid;
          dec_ctx_r.fp_offset  <= i_ts.fp_offset;
        end
      end

      // STS result of the frame being closed out; any other is ignored
      if (i_sts_res.valid && (dec_r == D_STS) && !dec_ctx_r.sts_seen) begin
        dec_ctx_r.sts_seen <= 1'b1;
        dec_ctx_r.sts_fail <= i_sts_res.fail;
        dec_ctx_r.sts_diff <= i_sts_res.diff;
        dec_ctx_r.sts_qual <= i_sts_res.quality;
        dec_ctx_r.aoa.invalid <= i_aoa.invalid;
        dec_ctx_r.aoa.clip    <= i_aoa.clip;
        dec_ctx_r.aoa.pdoa    <= i_aoa.pdoa;
        dec_ctx_r.aoa.angle   <= i_aoa.angle;
        dec_ctx_r.aoa.mag0    <= i_aoa.mag0;
        dec_ctx_r.aoa.mag1    <= i_aoa.mag1;
      end

      // Decoder state
      if (close_now) begin
        dec_r      <= D_IDLE;
        dec_resv_r <= 1'b0;
      end else if ((dec_r == D_RUN) && frame_end) begin
        dec_r <= D_END;
      end

      if (close_now && dec_resv_r) begin
        close_pend_r <= 1'b1;
        close_tr_r   <= trailer;
        close_qnum_r <= qnum;
        close_qden_r <= qden;
      end else if (close_pend_r && close_ready) begin
        close_pend_r <= 1'b0;
      end

      if (promote) begin
        dec_r          <= new_ctx.sts ? D_STS : D_RUN;
        dec_ctx_r      <= new_ctx;
        dec_resv_r     <= can_reserve;
        sfd_idx_r      <= promote_idx;
        promote_pend_r <= 1'b0;
        if (!i_tl.frame_start) begin
          acq_ctx_r.valid <= 1'b0;
        end
      end else if (promote_req) begin
        promote_pend_r <= 1'b1;
        if (i_tl.sfd) begin
          promote_idx_r <= i_tl.sfd_idx;
        end
      end

      if (abort) begin
        promote_pend_r <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Datapath
  // ===========================================================================
  mub_rx_ccdm u_ccdm (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_clear    (dec_clear),
      .i_active   (dec_r == D_RUN),
      .i_sym      (i_sym),
      .i_hdr_known(hdr_known),
      .i_n_h      (n_h),
      .i_rate     (rate),
      .o_dsym     (dsym),
      .o_overrun  (overrun)
  );

  mub_rx_demap u_demap (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(dec_clear),
      .i_dsym (dsym),
      .o_bit  (dbit)
  );

  mub_rx_parse u_parse (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_clear      (dec_clear),
      .i_bit        (dbit),
      .i_sfd_idx    (sfd_idx_r),
      .o_phy_done   (phy_done),
      .o_hdr_known  (hdr_known),
      .o_n_h        (n_h),
      .o_rate       (rate),
      .o_mhr_len    (mhr_len),
      .o_payload_len(payload_len),
      .o_end_idx    (end_idx),
      .o_hdr_ok     (hdr_ok),
      .o_hdr_err    (hdr_err),
      .o_hdr_invalid(hdr_invalid),
      .o_hcs_err    (hcs_err),
      .o_crc_err    (crc_err),
      .o_frame_end  (frame_end),
      .o_oct_valid  (oct_valid),
      .o_oct        (oct),
      .o_oct_idle   (oct_idle),
      .o_qnum       (qnum),
      .o_qden       (qden)
  );

  mub_rx_buf u_buf (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_reserve    (promote && can_reserve),
      .o_can_reserve(can_reserve),
      .i_oct_valid  (oct_valid && dec_resv_r && !dec_clear),
      .i_oct        (oct),
      .i_close      (close_pend_r),
      .i_trailer    (close_tr_r),
      .i_qnum       (close_qnum_r),
      .i_qden       (close_qden_r),
      .o_close_ready(close_ready),
      .o_cut        (buf_cut),
      .o_frame_done (buf_done),
      .o_done_gen   (buf_done_gen),
      .o_done_tr    (buf_done_tr),
      .o_rx_tvalid  (o_rx_tvalid),
      .i_rx_tready  (i_rx_tready),
      .o_rx_tdata   (o_rx_tdata),
      .o_rx_tkeep   (o_rx_tkeep),
      .o_rx_tlast   (o_rx_tlast),
      .o_rx_tuser   (o_rx_tuser)
  );

  // ===========================================================================
  // Header result and events
  // ===========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_rxhdr <= '0;
      o_evt   <= '0;
      o_sts   <= '0;
      o_aoa   <= '0;
    end else begin
      o_rxhdr.valid <= hdr_ok && (dec_r == D_RUN) && !dec_clear;
      o_rxhdr.stop  <= hdr_err && (dec_r == D_RUN) && !abort && !forced;
      if (hdr_ok) begin
        o_rxhdr.end_idx <= end_idx;
      end

      o_evt.hdr_valid  <= hdr_ok && (dec_r == D_RUN) && !dec_clear;
      o_evt.hdr_err    <= hdr_err && (dec_r == D_RUN) && !abort && !forced;
      o_evt.frame_done <= buf_done;
      o_evt.dropped    <= promote && !can_reserve;
      o_evt.cut        <= buf_cut;

      o_sts.valid <= buf_done && buf_done_tr.sts;
      if (buf_done) begin
        o_sts.fail    <= buf_done_tr.flags[FLAG_STS_FAIL];
        o_sts.diff    <= buf_done_tr.sts_diff;
        o_sts.quality <= buf_done_tr.sts_qual;
        o_sts.ctr     <= buf_done_tr.sts_ctr;
        o_aoa         <= buf_done_tr.aoa;
      end
      if (buf_done) begin
        o_evt.gen <= buf_done_gen;
      end else if (promote) begin
        o_evt.gen <= new_ctx.gen;
      end else begin
        o_evt.gen <= dec_ctx_r.gen;
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
  ccdm_keeps_up_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !overrun);

  one_close_at_a_time_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (close_now && dec_resv_r) |-> !close_pend_r);

  phy_before_payload_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) hdr_ok |-> phy_done);

  // The AoA unit and the frame context agree on the kind of frame, and an
  // invalid result has zero fields
  aoa_frame_agrees_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_sts_res.valid && (dec_r == D_STS) && !dec_ctx_r.sts_seen
    |-> i_aoa.frame == dec_ctx_r.aoa.frame);

  aoa_invalid_zero_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_sts_res.valid && i_aoa.invalid
    |-> !i_aoa.clip && (i_aoa.pdoa == '0) && (i_aoa.angle == '0) && (i_aoa.mag0 == '0)
        && (i_aoa.mag1 == '0));

  sts_decodes_nothing_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (dec_r == D_STS) |-> !dbit.valid);

endmodule
