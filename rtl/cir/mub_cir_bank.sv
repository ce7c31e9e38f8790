// =============================================================================
// mub_cir_bank.sv : one bin-modulo-4 bank with read-modify-write
// =============================================================================

module mub_cir_bank
  import mub_pkg::*;
  import mub_cir_pkg::*;
(
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_abort,
    input  mub_cir_item_s               i_item,
    input  logic                        i_rd_en,
    input  logic          [BANK_AW-1:0] i_rd_addr,
    output cplx24_t                     o_rd_data,
    output logic                        o_update
);

  localparam int WORD_W = $bits(cplx24_t);

  mub_cir_item_s               b1_item_r;
  mub_cir_item_s               b2_item_r;
  cplx24_t                     b2_group_r;
  cplx24_t                     b2_main_r;
  logic                        b3_group_wr_r;
  logic                        b3_main_wr_r;
  logic          [BANK_AW-1:0] b3_addr_r;
  cplx24_t                     b3_group_r;
  cplx24_t                     b3_main_r;

  logic                        group_rd_en;
  logic                        main_rd_en;
  logic          [BANK_AW-1:0] rd_addr;
  logic          [ WORD_W-1:0] group_rd_data;
  logic          [ WORD_W-1:0] main_rd_data;

  // ===========================================================================
  // Reads: updates, or the main bank once accumulation has drained
  // ===========================================================================
  // The group bank is never read out. An open group keeps the cross terms of
  // its segment edges, which only the following positive pair cancels.
  always_comb begin
    if (i_rd_en) begin
      group_rd_en = 1'b0;
      main_rd_en  = 1'b1;
      rd_addr     = i_rd_addr;
    end else begin
      group_rd_en = i_item.valid && ((i_item.group_op == OP_ADD) || (i_item.main_op != OP_NONE));
      main_rd_en  = i_item.valid && (i_item.main_op == OP_ADD);
      rd_addr     = i_item.addr;
    end
  end

  assign o_rd_data = cplx24_t'(main_rd_data);

  // ===========================================================================
  // Update pipeline
  // ===========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      b1_item_r     <= '0;
      b2_item_r     <= '0;
      b3_group_wr_r <= 1'b0;
      b3_main_wr_r  <= 1'b0;
    end else begin
      b1_item_r     <= i_item;
      b2_item_r     <= b1_item_r;
      b3_group_wr_r <= b2_item_r.valid && (b2_item_r.group_op != OP_NONE);
      b3_main_wr_r  <= b2_item_r.valid && (b2_item_r.main_op != OP_NONE);
    end
  end

  // Read data gets a stage of its own
  always_ff @(posedge i_clk) begin
    b2_group_r <= cplx24_t'(group_rd_data);
    b2_main_r  <= cplx24_t'(main_rd_data);
  end

  always_ff @(posedge i_clk) begin
    b3_addr_r <= b2_item_r.addr;
    if (b2_item_r.group_op == OP_ADD) begin
      b3_group_r.re <= b2_group_r.re + CIR_W'(b2_item_r.value.re);
      b3_group_r.im <= b2_group_r.im + CIR_W'(b2_item_r.value.im);
    end else begin
      b3_group_r.re <= CIR_W'(b2_item_r.value.re);
      b3_group_r.im <= CIR_W'(b2_item_r.value.im);
    end
    if (b2_item_r.main_op == OP_ADD) begin
      b3_main_r.re <= b2_main_r.re + b2_group_r.re;
      b3_main_r.im <= b2_main_r.im + b2_group_r.im;
    end else begin
      b3_main_r <= b2_group_r;
    end
  end

  assign o_update = i_item.valid || b1_item_r.valid || b2_item_r.valid || b3_group_wr_r ||
                    b3_main_wr_r;

  // ===========================================================================
  // Group and main RAMs
  // ===========================================================================
  mub_ram_1r1w #(
      .DEPTH(BANK_DEPTH),
      .WIDTH(WORD_W)
  ) u_group (
      .i_clk    (i_clk),
      .i_wr_en  (b3_group_wr_r && i_rst_n),
      .i_wr_addr(b3_addr_r),
      .i_wr_data(b3_group_r),
      .i_rd_en  (group_rd_en && i_rst_n),
      .i_rd_addr(rd_addr),
      .o_rd_data(group_rd_data)
  );

  mub_ram_1r1w #(
      .DEPTH(BANK_DEPTH),
      .WIDTH(WORD_W)
  ) u_main (
      .i_clk    (i_clk),
      .i_wr_en  (b3_main_wr_r && i_rst_n),
      .i_wr_addr(b3_addr_r),
      .i_wr_data(b3_main_r),
      .i_rd_en  (main_rd_en && i_rst_n),
      .i_rd_addr(rd_addr),
      .o_rd_data(main_rd_data)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================
  readout_idle_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rd_en |-> !i_item.valid && !b1_item_r.valid && !b2_item_r.valid && !b3_group_wr_r &&
                !b3_main_wr_r);

  no_read_write_hit_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (b3_group_wr_r && group_rd_en) |-> (b3_addr_r != rd_addr));

  no_main_read_write_hit_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (b3_main_wr_r && main_rd_en) |-> (b3_addr_r != rd_addr));

  // An update never reads a bin whose earlier update is still in flight
  rmw_apart_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_item.valid |-> !(b1_item_r.valid && (b1_item_r.addr == i_item.addr)) &&
                     !(b2_item_r.valid && (b2_item_r.addr == i_item.addr)) &&
                     !((b3_group_wr_r || b3_main_wr_r) && (b3_addr_r == i_item.addr)));

endmodule
