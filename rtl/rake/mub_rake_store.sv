// =============================================================================
// mub_rake_store.sv : fixed 2,048-sample delay of the derotated stream
// =============================================================================

module mub_rake_store
  import mub_pkg::*;
  import mub_rake_pkg::*;
(
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  mub_smp_s              i_smp,
    output logic     [SIDX_W-1:0] o_idx,
    output cplx8_t   [ LANES-1:0] o_samples
);

  // ---------------------------------------------------------------------------
  // Ring addressing
  // ---------------------------------------------------------------------------
  // The ring is written every clock and read one entry ahead of the write, so
  // a word comes back STORE_DEPTH clocks after it was written.
  logic [STORE_AW-1:0] wr_addr_r;
  logic [STORE_AW-1:0] rd_addr;
  logic [STORE_AW-1:0] fill_r;
  logic                primed_r;

  assign rd_addr = (wr_addr_r == STORE_AW'(STORE_DEPTH - 1)) ? '0 : wr_addr_r + 1'b1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_addr_r <= '0;
      fill_r    <= '0;
      primed_r  <= 1'b0;
    end else begin
      wr_addr_r <= rd_addr;
      if (!primed_r) begin
        fill_r   <= fill_r + 1'b1;
        primed_r <= (fill_r == STORE_AW'(STORE_DEPTH));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Sample RAM
  // ---------------------------------------------------------------------------
  logic [STORE_W-1:0] wr_data;
  logic [STORE_W-1:0] rd_data;

  assign wr_data = {i_smp.valid, i_smp.s};

  mub_ram_1r1w #(
      .DEPTH(STORE_DEPTH),
      .WIDTH(STORE_W)
  ) u_ram (
      .i_clk    (i_clk),
      .i_wr_en  (i_rst_n),
      .i_wr_addr(wr_addr_r),
      .i_wr_data(wr_data),
      .i_rd_en  (i_rst_n),
      .i_rd_addr(rd_addr),
      .o_rd_data(rd_data)
  );

  // ---------------------------------------------------------------------------
  // Lane realignment
  // ---------------------------------------------------------------------------
  // 2,048 samples are 682 clocks and two lanes, so lanes 1 and 2 of one word
  // are joined with lane 0 of the next. Samples that were not valid on entry
  // leave as zero.
  logic               rd_valid;
  cplx8_t [LANES-1:0] rd_s;
  logic               prev_valid_r;
  cplx8_t [LANES-1:1] prev_s_r;

  assign {rd_valid, rd_s} = rd_data;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prev_valid_r <= 1'b0;
      prev_s_r     <= '0;
      o_idx        <= '0;
      o_samples    <= '0;
    end else begin
      prev_valid_r <= rd_valid & primed_r;
      prev_s_r     <= rd_s[LANES-1:1];
      o_idx        <= i_smp.idx - SIDX_W'(STORE_DELAY);
      o_samples[0] <= prev_valid_r ? prev_s_r[1] : '0;
      o_samples[1] <= prev_valid_r ? prev_s_r[2] : '0;
      o_samples[2] <= (rd_valid && primed_r) ? rd_s[0] : '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  a_no_collision :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rd_addr != wr_addr_r);
  a_ring_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(wr_addr_r) < STORE_DEPTH);

endmodule
