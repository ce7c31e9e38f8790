// =============================================================================
// formal_host_cir.sv : APB completion bound with the estimate readout
// =============================================================================

module formal_host_cir
  import mub_pkg::*;
  import mub_reg_pkg::*;
(
    input logic                        i_clk,
    input logic                        rst_in,
    input logic                        psel,
    input logic                        penable,
    input logic                        pwrite,
    input logic           [      11:0] paddr,
    input logic           [      31:0] pwdata,
    input logic           [       3:0] pstrb,
    input logic           [       2:0] pprot,
    input logic           [TIME_W-1:0] time_now,
    input mub_host_view_s              view,
    input mub_host_evt_s               evt,
    input logic                        pkt_ready,
    input mub_acq_evt_s                acq_evt,
    input mub_rx_evt_s                 rx_evt,
    input mub_ts_s                     ts,
    input mub_aoa_res_s                rx_aoa,
    input mub_aoa_cal_s                aoa_cal,
    input mub_cir_rsp_s                cir_rsp
);

  // Latest answer of the estimate read port, in clocks after the request
  localparam int CIR_LATENCY = 4;
  localparam int WAIT_LIMIT = 8;

  // ===========================================================================
  // Reset
  // ===========================================================================
  // Reset is asserted in the first clock and may be asserted again at any time
  logic init_r = 1'b1;
  logic rst_n;
  logic rst_n_prev_r = 1'b0;

  always_ff @(posedge i_clk) begin
    init_r       <= 1'b0;
    rst_n_prev_r <= rst_n;
  end

  assign rst_n = !init_r && rst_in;

  logic            [31:0] prdata;
  logic                   pready;
  logic                   pslverr;
  logic                   irq;
  mub_cir_req_s           cir_req;
  mub_cfg_s               shadow;
  mub_live_s              live_cfg;
  mub_host_times_s        times;
  mub_host_cmd_s          cmd;

  mub_host_regs dut (
      .i_clk      (i_clk),
      .i_rst_n    (rst_n),
      .i_psel     (psel),
      .i_penable  (penable),
      .i_pwrite   (pwrite),
      .i_paddr    (paddr),
      .i_pwdata   (pwdata),
      .i_pstrb    (pstrb),
      .i_pprot    (pprot),
      .o_prdata   (prdata),
      .o_pready   (pready),
      .o_pslverr  (pslverr),
      .o_irq      (irq),
      .i_time     (time_now),
      .i_view     (view),
      .i_evt      (evt),
      .i_pkt_ready(pkt_ready),
      .i_acq_evt  (acq_evt),
      .i_rx_evt   (rx_evt),
      .i_ts       (ts),
      .i_rx_aoa   (rx_aoa),
      .i_aoa_cal  (aoa_cal),
      .i_cir_rsp  (cir_rsp),
      .o_cir_req  (cir_req),
      .o_shadow   (shadow),
      .o_live     (live_cfg),
      .o_times    (times),
      .o_cmd      (cmd)
  );

  // ===========================================================================
  // APB master
  // ===========================================================================
  // An access phase that sees no PREADY is held, unchanged, into the next clock
  logic        held_r;
  logic [11:0] held_addr_r;
  logic        held_write_r;
  logic [31:0] held_wdata_r;
  logic [ 3:0] held_strb_r;
  logic        access;
  logic        cir_re_read;
  logic        held_cir_re;

  always_ff @(posedge i_clk) begin
    held_r       <= psel && penable && !pready;
    held_addr_r  <= paddr;
    held_write_r <= pwrite;
    held_wdata_r <= pwdata;
    held_strb_r  <= pstrb;
  end

  always_comb begin
    if (held_r) begin
      assume (psel && penable);
      assume (paddr == held_addr_r && pwrite == held_write_r);
      assume (pwdata == held_wdata_r && pstrb == held_strb_r);
    end
  end

  assign access      = psel && penable && rst_n && rst_n_prev_r;
  assign cir_re_read = !pwrite && (paddr[11:2] == REG_CIR_RE[11:2]);
  assign held_cir_re = !held_write_r && (held_addr_r[11:2] == REG_CIR_RE[11:2]);

  // ===========================================================================
  // Estimate read port
  // ===========================================================================
  // Every request is answered once, within CIR_LATENCY clocks, and a response
  // comes at no other time. Reset clears the port together with the host.
  logic       cir_pending_r = 1'b0;
  logic [3:0] cir_age_r = 4'd0;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      cir_pending_r <= 1'b0;
      cir_age_r     <= '0;
    end else if (cir_req.valid) begin
      cir_pending_r <= 1'b1;
      cir_age_r     <= 4'd1;
    end else if (cir_rsp.valid) begin
      cir_pending_r <= 1'b0;
      cir_age_r     <= '0;
    end else if (cir_pending_r) begin
      cir_age_r <= cir_age_r + 1'b1;
    end
  end

  always_comb begin
    if (cir_rsp.valid) assume (cir_pending_r);
    if (cir_pending_r && cir_age_r == 4'(CIR_LATENCY)) assume (cir_rsp.valid);
  end

  // ===========================================================================
  // Wait states
  // ===========================================================================
  logic [3:0] wait_clocks_r = 4'd0;

  always_ff @(posedge i_clk) begin
    if (access && !pready) wait_clocks_r <= wait_clocks_r + 1'b1;
    else wait_clocks_r <= '0;
  end

  // ===========================================================================
  // Properties
  // ===========================================================================
  always_comb begin
    // Completion
    if (access && wait_clocks_r == 4'(WAIT_LIMIT - 1)) assert (pready);
    if (access && !cir_re_read) assert (pready);
    if (access && cir_re_read && wait_clocks_r == '0 && !cir_rsp.readable) begin
      assert (pready && pslverr);
    end

    // Response signals
    if (pready) assert (access);
    if (pslverr) assert (pready);
    if (!(pready && !pwrite && !pslverr)) assert (prdata == '0);

    // One request at a time, for a CIR_RE read while the estimate is readable
    if (cir_req.valid) begin
      assert (access && cir_re_read && cir_rsp.readable);
      assert (!cir_pending_r);
    end

    // Wait count against the outstanding request
    if (rst_n_prev_r) assert (dut.cir_wait_r == cir_pending_r);
    assert (wait_clocks_r == (cir_pending_r ? cir_age_r : 4'd0));
    if (cir_pending_r) begin
      assert (cir_age_r != '0 && cir_age_r <= 4'(CIR_LATENCY));
      assert (held_r && held_cir_re && rst_n_prev_r);
    end
  end

endmodule
