// =============================================================================
// mub_cir_map.sv : delayed correlations to per-bank bin updates
// =============================================================================

module mub_cir_map
  import mub_pkg::*;
  import mub_cir_pkg::*;
(
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_abort,
    input  mub_corr_s                 i_head,
    input  mub_cir_slot_s             i_cur,
    input  mub_cir_slot_s             i_next,
    output mub_cir_item_s [BANKS-1:0] o_item
);

  localparam int SLOTS = 2;
  localparam int CANDS = SLOTS * LANES;

  // ===========================================================================
  // Offsets from each pair's first sample
  // ===========================================================================
  logic                                              m1_valid_r;
  cplx17_t       [LANES-1:0]                         m1_ca_r;
  cplx17_t       [LANES-1:0]                         m1_cb_r;
  logic          [SLOTS-1:0][SIDX_W-1:0]             m1_diff_r;
  mub_cir_slot_s [SLOTS-1:0]                         m1_slot_r;

  logic                                              m2_valid_r;
  cplx17_t       [LANES-1:0]                         m2_ca_r;
  cplx17_t       [LANES-1:0]                         m2_cb_r;
  logic          [SLOTS-1:0][ LANES-1:0][SIDX_W-1:0] m2_off_r;
  mub_cir_slot_s [SLOTS-1:0]                         m2_slot_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      m1_valid_r <= 1'b0;
      m2_valid_r <= 1'b0;
    end else begin
      m1_valid_r <= i_head.valid && (i_cur.valid || i_next.valid);
      m2_valid_r <= m1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    m1_ca_r      <= i_head.ca;
    m1_cb_r      <= i_head.cb;
    m1_diff_r[0] <= i_head.idx - i_cur.base;
    m1_diff_r[1] <= i_head.idx - i_next.base;
    m1_slot_r[0] <= i_cur;
    m1_slot_r[1] <= i_next;

    m2_ca_r      <= m1_ca_r;
    m2_cb_r      <= m1_cb_r;
    m2_slot_r    <= m1_slot_r;
    for (int slot = 0; slot < SLOTS; slot++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        m2_off_r[slot][lane] <= m1_diff_r[slot] + SIDX_W'(lane);
      end
    end
  end

  // ===========================================================================
  // Candidate updates, one per lane and pair
  // ===========================================================================
  mub_cir_item_s [CANDS-1:0]      cand;
  logic          [CANDS-1:0][1:0] cand_bank;
  mub_cir_item_s [CANDS-1:0]      m3_cand_r;
  logic          [CANDS-1:0][1:0] m3_bank_r;

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        logic        [SIDX_W-1:0] offset;
        logic                     in_pair;
        logic                     part_b;
        mub_cir_op_e              group_op;
        mub_cir_op_e              main_op;
        cplx18_t                  value;

        offset   = m2_off_r[slot][lane];
        in_pair  = m2_valid_r && m2_slot_r[slot].valid && (offset[SIDX_W-1:11] == '0);
        part_b   = offset[10];
        group_op = part_b ? m2_slot_r[slot].b_group : m2_slot_r[slot].a_group;
        main_op  = part_b ? OP_NONE : m2_slot_r[slot].a_main;
        if (!part_b) begin
          value.re = VAL_W'(m2_ca_r[lane].re);
          value.im = VAL_W'(m2_ca_r[lane].im);
        end else if (m2_slot_r[slot].b_neg) begin
          value.re = -VAL_W'(m2_cb_r[lane].re);
          value.im = -VAL_W'(m2_cb_r[lane].im);
        end else begin
          value.re = VAL_W'(m2_cb_r[lane].re);
          value.im = VAL_W'(m2_cb_r[lane].im);
        end

        cand[slot*LANES+lane].valid    = in_pair && ((group_op != OP_NONE) || (main_op != OP_NONE));
        cand[slot*LANES+lane].addr     = offset[9:2];
        cand[slot*LANES+lane].group_op = group_op;
        cand[slot*LANES+lane].main_op  = main_op;
        cand[slot*LANES+lane].value    = value;
        cand_bank[slot*LANES+lane]     = offset[1:0];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      m3_cand_r <= '0;
    end else begin
      m3_cand_r <= cand;
    end
    m3_bank_r <= cand_bank;
  end

  // ===========================================================================
  // Bank routing
  // ===========================================================================
  // Up to four consecutive bins arrive together, one of them only at a
  // backward bin step, so each bank takes at most one update per clock.
  logic [BANKS-1:0][CANDS-1:0] hit;

  always_comb begin
    for (int bank = 0; bank < BANKS; bank++) begin
      for (int index = 0; index < CANDS; index++) begin
        hit[bank][index] = m3_cand_r[index].valid && (m3_bank_r[index] == 2'(bank));
      end
    end
  end

  mub_cir_item_s [BANKS-1:0] routed;

  always_comb begin
    for (int bank = 0; bank < BANKS; bank++) begin
      routed[bank] = '0;
      for (int index = 0; index < CANDS; index++) begin
        if (hit[bank][index]) begin
          routed[bank] = routed[bank] | m3_cand_r[index];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      o_item <= '0;
    end else begin
      o_item <= routed;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_check
    one_per_bank_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(hit[bank]));
  end

endmodule
