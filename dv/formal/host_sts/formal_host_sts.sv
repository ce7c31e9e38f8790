// =============================================================================
// formal_host_sts.sv : STS key and counter banks proof
// =============================================================================

module formal_host_sts
  import mub_pkg::*;
  import mub_reg_pkg::*;
(
    input logic                       i_clk,
    input mub_cfg_s                   shadow,
    input mub_sts_bank_s              sts_shadow,
    input logic                       commit,
    input logic                       commit_at,
    input logic          [SIDX_W-1:0] commit_time,
    input logic          [SIDX_W-1:0] sidx,
    input logic                       frame_busy,
    input logic                       tx_accept,
    input logic                       acquired,
    input logic                       tx_advance,
    input logic          [       1:0] tx_seg,
    input logic                       rx_advance,
    input logic          [       1:0] rx_seg
);

  // ===========================================================================
  // Reset
  // ===========================================================================
  logic init_r = 1'b1;
  logic up_r = 1'b0;
  logic rst_n;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
    up_r   <= !init_r;
  end

  assign rst_n = !init_r;

  // ===========================================================================
  // Bank
  // ===========================================================================
  mub_cfg_s     cfg;
  mub_sts_key_s sts_tx;
  mub_sts_key_s sts_rx;
  logic         ready;
  logic         pending;
  logic         timed;
  logic         apply;

  mub_host_bank u_bank (
      .i_clk        (i_clk),
      .i_rst_n      (rst_n),
      .i_shadow     (shadow),
      .i_sts_shadow (sts_shadow),
      .i_commit     (commit),
      .i_commit_at  (commit_at),
      .i_commit_time(commit_time),
      .i_sidx       (sidx),
      .i_frame_busy (frame_busy),
      .i_tx_accept  (tx_accept),
      .i_acquired   (acquired),
      .i_tx_advance (tx_advance),
      .i_tx_seg     (tx_seg),
      .i_rx_advance (rx_advance),
      .i_rx_seg     (rx_seg),
      .o_cfg        (cfg),
      .o_sts_tx     (sts_tx),
      .o_sts_rx     (sts_rx),
      .o_sts_ready  (ready),
      .o_pending    (pending),
      .o_timed      (timed),
      .o_apply      (apply)
  );

  // ===========================================================================
  // Environment of the host
  // ===========================================================================
  // A TX advance follows a start one clock earlier that had room, with no
  // application or other advance in between, and steps by that start's
  // STS_SEG. An RX advance comes once per acquisition that had room, and no
  // application lies between them.
  logic       tx_ok_prev_r;
  logic [1:0] seg_prev_r;
  logic       apply_prev_r;
  logic       tx_advance_prev_r;
  logic       rx_armed_r;
  logic [1:0] rx_seg_r;
  logic       request;

  assign request = commit || commit_at;

  always_ff @(posedge i_clk) begin
    tx_ok_prev_r      <= sts_tx.ok;
    seg_prev_r        <= cfg.sts_seg;
    apply_prev_r      <= apply;
    tx_advance_prev_r <= tx_advance;
    if (!rst_n || apply || rx_advance) rx_armed_r <= 1'b0;
    else if (acquired) rx_armed_r <= sts_rx.ok;
    if (acquired) rx_seg_r <= cfg.sts_seg;
  end

  always_comb begin
    assume (shadow.sts_seg <= 2'(LIMIT_STS_SEG_MAX));
    if (up_r) begin
      if (tx_advance) begin
        assume (tx_ok_prev_r && !apply_prev_r && !tx_advance_prev_r);
        assume (tx_seg == seg_prev_r);
      end
      if (rx_advance) begin
        assume (rx_armed_r && !acquired);
        assume (rx_seg == rx_seg_r);
      end
    end
  end

  // ===========================================================================
  // Reference model
  // ===========================================================================
  // Flags of a request OR into the pending ones, which an application in the
  // same clock has already taken. An application loads the flagged values
  // over any advance of its clock.
  logic [AES_W-1:0] m_pending  [3];
  logic             m_flag     [3];
  logic [AES_W-1:0] m_active   [3];
  logic             m_loaded   [3];
  logic [AES_W-1:0] active_prev[3];
  logic             load_prev  [3];
  logic [AES_W-1:0] shadow_value[3];
  logic             shadow_flag[3];
  logic [AES_W-1:0] dut_active [3];
  logic             dut_flag   [3];
  logic             advance    [3];
  logic [1:0]       step_seg   [3];

  function automatic logic [AES_W-1:0] step(input logic [AES_W-1:0] v, input logic [1:0] seg);
    return {v[AES_W-1:STS_CTR_W], v[STS_CTR_W-1:0] + (STS_CTR_W'(16) << seg)};
  endfunction

  function automatic logic fits(input logic [AES_W-1:0] v, input logic [1:0] seg);
    return ({1'b0, v[STS_CTR_W-1:0]} + ((STS_CTR_W + 1)'(16) << seg)) <= 33'h0_FFFF_FFFF;
  endfunction

  always_comb begin
    shadow_value = '{sts_shadow.key, sts_shadow.tx_v, sts_shadow.rx_v};
    shadow_flag  = '{sts_shadow.key_wr, sts_shadow.tx_v_wr, sts_shadow.rx_v_wr};
    dut_active   = '{sts_tx.key, sts_tx.v, sts_rx.v};
    dut_flag     = '{u_bank.pending_sts_r.key_wr, u_bank.pending_sts_r.tx_v_wr,
                     u_bank.pending_sts_r.rx_v_wr};
    advance      = '{1'b0, tx_advance, rx_advance};
    step_seg     = '{2'd0, tx_seg, rx_seg};
  end

  always_ff @(posedge i_clk) begin
    for (int v = 0; v < 3; v++) begin
      active_prev[v] <= dut_active[v];
      load_prev[v]   <= apply && m_flag[v];
      if (!rst_n) begin
        m_pending[v] <= '0;
        m_flag[v]    <= 1'b0;
        m_active[v]  <= '0;
        m_loaded[v]  <= 1'b0;
      end else begin
        if (request) begin
          m_pending[v] <= shadow_value[v];
          m_flag[v]    <= shadow_flag[v] || (m_flag[v] && !apply);
        end else if (apply) begin
          m_flag[v] <= 1'b0;
        end
        if (apply && m_flag[v]) m_active[v] <= m_pending[v];
        else if (advance[v]) m_active[v] <= step(m_active[v], step_seg[v]);
      end
    end

    // A key load counts only the counters loaded with it or after it
    if (rst_n && apply) begin
      if (m_flag[0]) begin
        m_loaded[0] <= 1'b1;
        m_loaded[1] <= m_flag[1];
        m_loaded[2] <= m_flag[2];
      end else begin
        m_loaded[1] <= m_loaded[1] || m_flag[1];
        m_loaded[2] <= m_loaded[2] || m_flag[2];
      end
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================
  logic m_ready;

  assign m_ready = m_loaded[0] && m_loaded[1] && m_loaded[2];

  always_comb begin
    if (up_r) begin
      // Values, flags and STS_READY follow the model
      for (int v = 0; v < 3; v++) begin
        assert (dut_active[v] == m_active[v]);
        assert (dut_flag[v] == m_flag[v]);
      end
      assert (u_bank.pending_sts_r.tx_v == m_pending[1] || !m_flag[1]);
      assert (u_bank.pending_sts_r.rx_v == m_pending[2] || !m_flag[2]);
      assert (u_bank.pending_sts_r.key == m_pending[0] || !m_flag[0]);
      assert (sts_tx.key == sts_rx.key);
      assert (ready == m_ready);
      assert (u_bank.key_loaded_r == m_loaded[0]);
      assert (u_bank.tx_v_loaded_r == m_loaded[1]);
      assert (u_bank.rx_v_loaded_r == m_loaded[2]);

      // ok is STS_READY with room for the frame's blocks
      assert (cfg.sts_seg <= 2'(LIMIT_STS_SEG_MAX));
      assert (u_bank.pending_r.sts_seg <= 2'(LIMIT_STS_SEG_MAX));
      assert (sts_tx.ok == (m_ready && fits(sts_tx.v, cfg.sts_seg)));
      assert (sts_rx.ok == (m_ready && fits(sts_rx.v, cfg.sts_seg)));

      // An acquisition with room keeps it until its advance
      if (rx_armed_r) assert (sts_rx.ok && (rx_seg_r == cfg.sts_seg));

      // A value changes only by a load or by its own advance, which never wraps
      for (int v = 0; v < 3; v++) begin
        if (!load_prev[v] && (dut_active[v] != active_prev[v])) begin
          assert (v != 0);
          assert (dut_active[v][AES_W-1:STS_CTR_W] == active_prev[v][AES_W-1:STS_CTR_W]);
          assert (dut_active[v][STS_CTR_W-1:0] > active_prev[v][STS_CTR_W-1:0]);
        end
      end
    end
  end

endmodule
