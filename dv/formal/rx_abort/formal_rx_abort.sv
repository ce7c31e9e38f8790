// =============================================================================
// formal_rx_abort.sv : receive back-end abort progress proof
// =============================================================================

module formal_rx_abort
  import mub_pkg::*;
  import mub_rx_pkg::*;
(
    input logic        i_clk,
    input mub_cfg_s    cfg,
    input mub_rx_cmd_s rx_cmd,
    input mub_tl_s     tl,
    input mub_est_s    est,
    input mub_ts_s     ts,
    input mub_sym_s    sym,
    input logic [31:0] sts_ctr,
    input mub_sts_res_s sts_res,
    input mub_aoa_res_s aoa,
    input logic        tready
);

  // The closer needs 23 clocks, and one close may be ahead of the aborted one
  localparam int ABORT_BOUND = 2 * 23 + 2;

  // ===========================================================================
  // Reset
  // ===========================================================================
  logic init_r = 1'b1;
  logic rst_n;

  always_ff @(posedge i_clk) init_r <= 1'b0;

  assign rst_n = !init_r;

  mub_rxhdr_s         rxhdr;
  mub_rx_evt_s        evt;
  logic               tvalid;
  logic        [31:0] tdata;
  logic        [ 3:0] tkeep;
  logic               tlast;
  logic               tuser;
  // The STS and AoA fields of a packet play no part in the abort
  /* verilator lint_off UNUSEDSIGNAL */
  mub_rx_sts_s        rx_sts;
  mub_aoa_res_s       rx_aoa;
  /* verilator lint_on UNUSEDSIGNAL */

  mub_rx dut (
      .i_clk      (i_clk),
      .i_rst_n    (rst_n),
      .i_cfg      (cfg),
      .i_rx_cmd   (rx_cmd),
      .i_tl       (tl),
      .i_est      (est),
      .i_ts       (ts),
      .i_sym      (sym),
      .i_sts_ctr  (sts_ctr),
      .i_sts_res  (sts_res),
      .i_aoa      (aoa),
      .o_rxhdr    (rxhdr),
      .o_evt      (evt),
      .o_sts      (rx_sts),
      .o_aoa      (rx_aoa),
      .o_rx_tvalid(tvalid),
      .i_rx_tready(tready),
      .o_rx_tdata (tdata),
      .o_rx_tkeep (tkeep),
      .o_rx_tlast (tlast),
      .o_rx_tuser (tuser)
  );

  // ===========================================================================
  // Abort tracking
  // ===========================================================================
  // After an abort no new frame is started, so the aborted frame's close is
  // the last one to finish
  logic       abort_seen_r;
  logic       closing_r;
  logic [6:0] since_abort_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      abort_seen_r  <= 1'b0;
      closing_r     <= 1'b0;
      since_abort_r <= '0;
    end else begin
      if (rx_cmd.abort) begin
        abort_seen_r  <= 1'b1;
        closing_r     <= dut.dec_resv_r || dut.close_pend_r || (dut.u_buf.state_r != 3'd0);
        since_abort_r <= '0;
      end else if (abort_seen_r) begin
        if (since_abort_r != '1) since_abort_r <= since_abort_r + 1'b1;
        if (dut.close_pend_r == 1'b0 && dut.u_buf.state_r == 3'd0) closing_r <= 1'b0;
      end
    end
  end

  always_comb begin
    if (!rst_n) assume (!rx_cmd.abort);
    if (abort_seen_r) assume (!tl.sfd && !tl.frame_start && !rx_cmd.abort);
  end

  // ===========================================================================
  // Properties
  // ===========================================================================
  always_comb begin
    if (rst_n && abort_seen_r) begin
      // The decoder is idle in the clock after an abort
      if (since_abort_r == '0) assert (dut.dec_r == 2'd0);

      // Its packet is queued, and the closer idle, within the bound
      if (since_abort_r >= 7'(ABORT_BOUND)) begin
        assert (!closing_r);
        assert (dut.u_buf.state_r == 3'd0 && !dut.close_pend_r);
      end
    end
  end

endmodule
