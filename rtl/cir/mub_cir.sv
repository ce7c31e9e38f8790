// =============================================================================
// mub_cir.sv : coherent channel estimate accumulator
// =============================================================================

module mub_cir
  import mub_pkg::*;
  import mub_cir_pkg::*;
(
    input  logic         i_clk,
    input  logic         i_rst_n,
    input  mub_cfg_s     i_cfg,
    input  mub_rx_cmd_s  i_rx_cmd,
    input  mub_corr_s    i_corr,
    input  mub_tl_s      i_tl,
    input  mub_cir_req_s i_cir_req,
    output mub_est_s     o_est,
    output mub_win_s     o_win,
    output mub_fingers_s o_fingers,
    output mub_cir_rsp_s o_cir_rsp
);

  mub_corr_s                               head;
  mub_cir_slot_s                           cur;
  mub_cir_slot_s                           next;
  logic                                    abort;
  mub_cir_item_s [ BANKS-1:0]              item;

  logic                                    scan_start;
  logic          [       6:0]              scan_pairs;
  logic                                    scan_short;
  logic                                    scan_empty;
  logic          [SIDX_W-1:0]              scan_anchor;
  logic signed   [       7:0]              scan_step_sum;
  logic signed   [      11:0]              scan_step_acc;
  logic                                    scan_done;

  logic          [ BANKS-1:0]              rd_en;
  logic          [ BANKS-1:0][BANK_AW-1:0] rd_addr;
  cplx24_t       [ BANKS-1:0]              rd_data;
  logic          [ BANKS-1:0]              bank_update;

  logic          [ BANKS-1:0]              scan_rd_en;
  logic          [ BANKS-1:0][BANK_AW-1:0] scan_rd_addr;
  logic          [ BANKS-1:0]              host_rd_en;
  logic          [ BANKS-1:0][BANK_AW-1:0] host_rd_addr;

  // ===========================================================================
  // Sign-latency delay
  // ===========================================================================
  mub_cir_delay u_delay (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_corr (i_corr),
      .o_corr (head)
  );

  // ===========================================================================
  // Schedule and placement
  // ===========================================================================
  mub_cir_ctrl u_ctrl (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_cfg       (i_cfg),
      .i_rx_cmd    (i_rx_cmd),
      .i_tl        (i_tl),
      .i_head_valid(head.valid),
      .i_head_idx  (head.idx),
      .i_scan_done (scan_done),
      .o_cur       (cur),
      .o_next      (next),
      .o_abort     (abort),
      .o_scan_start(scan_start),
      .o_pairs     (scan_pairs),
      .o_short     (scan_short),
      .o_empty     (scan_empty),
      .o_anchor    (scan_anchor),
      .o_step_sum  (scan_step_sum),
      .o_step_acc  (scan_step_acc)
  );

  mub_cir_map u_map (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_abort(abort),
      .i_head (head),
      .i_cur  (cur),
      .i_next (next),
      .o_item (item)
  );

  // ===========================================================================
  // Banks by bin modulo 4
  // ===========================================================================
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    mub_cir_bank u_bank (
        .i_clk     (i_clk),
        .i_rst_n   (i_rst_n),
        .i_abort   (abort),
        .i_item    (item[bank]),
        .i_rd_en   (rd_en[bank]),
        .i_rd_addr (rd_addr[bank]),
        .o_rd_data (rd_data[bank]),
        .o_update  (bank_update[bank])
    );
  end

  // Host reads come only while the banks are idle, so they need no arbitration
  always_comb begin
    for (int bank = 0; bank < BANKS; bank++) begin
      rd_en[bank]   = scan_rd_en[bank] || host_rd_en[bank];
      rd_addr[bank] = host_rd_en[bank] ? host_rd_addr[bank] : scan_rd_addr[bank];
    end
  end

  // ===========================================================================
  // Readout
  // ===========================================================================
  mub_cir_scan u_scan (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_abort   (abort),
      .i_start   (scan_start),
      .i_pairs   (scan_pairs),
      .i_short   (scan_short),
      .i_empty   (scan_empty),
      .i_anchor  (scan_anchor),
      .i_step_sum(scan_step_sum),
      .i_step_acc(scan_step_acc),
      .o_rd_en   (scan_rd_en),
      .o_rd_addr (scan_rd_addr),
      .i_rd_data (rd_data),
      .o_est     (o_est),
      .o_win     (o_win),
      .o_fingers (o_fingers),
      .o_done    (scan_done)
  );

  // ===========================================================================
  // Host read port
  // ===========================================================================
  mub_cir_read u_read (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_frame_start(i_tl.frame_start),
      .i_abort      (abort),
      .i_done       (scan_done),
      .i_peak_bin   (o_est.peak_bin),
      .i_pairs      (o_est.pairs),
      .i_req        (i_cir_req),
      .o_rd_en      (host_rd_en),
      .o_rd_addr    (host_rd_addr),
      .i_rd_data    (rd_data),
      .o_rsp        (o_cir_rsp)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================
  est_known_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      o_est.valid
  ) && !$isunknown(
      o_win.valid
  ) && !$isunknown(
      o_fingers.valid
  ));

  host_read_alone_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (host_rd_en != '0) |-> (scan_rd_en == '0) && (bank_update == '0));

  // Every estimate sent holds whole folded groups or nothing
  whole_groups_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_est.valid |-> !o_est.pairs[0] && ((o_est.pairs == '0) == o_est.empty));

  win_after_est_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_est.valid && (o_est.pairs != '0) |-> ##[1:8] o_win.first);

endmodule
