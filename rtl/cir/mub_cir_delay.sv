// =============================================================================
// mub_cir_delay.sv : sign-latency delay of the correlations
// =============================================================================

module mub_cir_delay
  import mub_pkg::*;
  import mub_cir_pkg::*;
(
    input  logic      i_clk,
    input  logic      i_rst_n,
    input  mub_corr_s i_corr,
    output mub_corr_s o_corr
);

  localparam int DEPTH = SIGN_DELAY;
  localparam int ADDR_W = $clog2(DEPTH);
  localparam int WIDTH = $bits(mub_corr_s);

  logic [ADDR_W-1:0] wr_addr_r;
  logic [ADDR_W-1:0] rd_addr;
  logic [ WIDTH-1:0] rd_data;
  logic              primed_r;
  logic              primed_d_r;
  logic              run_r;

  // ===========================================================================
  // Circular buffer
  // ===========================================================================
  // The read address is the oldest entry, one ahead of the write address, so
  // a read never meets the write and every entry comes out DEPTH clocks later.
  assign rd_addr = (wr_addr_r == ADDR_W'(DEPTH - 1)) ? '0 : wr_addr_r + 1'b1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_addr_r  <= '0;
      primed_r   <= 1'b0;
      primed_d_r <= 1'b0;
      run_r      <= 1'b0;
    end else begin
      run_r      <= 1'b1;
      primed_d_r <= primed_r;
      if (run_r) begin
        wr_addr_r <= rd_addr;
        if (wr_addr_r == ADDR_W'(DEPTH - 2)) begin
          primed_r <= 1'b1;
        end
      end
    end
  end

  mub_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .i_clk    (i_clk),
      .i_wr_en  (run_r && i_rst_n),
      .i_wr_addr(wr_addr_r),
      .i_wr_data(i_corr),
      .i_rd_en  (run_r && i_rst_n),
      .i_rd_addr(rd_addr),
      .o_rd_data(rd_data)
  );

  // Entries not yet written since reset hold no data
  always_comb begin
    o_corr = rd_data;
    if (!primed_d_r) begin
      o_corr.valid = 1'b0;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
  no_collision_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rd_addr != wr_addr_r);

  known_valid_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(o_corr.valid));

endmodule
