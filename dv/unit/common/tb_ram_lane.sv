// =============================================================================
// tb_ram_lane.sv : random traffic and read check for one RAM
// =============================================================================

module tb_ram_lane #(
    parameter int DEPTH = 64,
    parameter int WIDTH = 32
) (
    input  logic        i_clk,
    input  logic        i_rst_n,
    input  logic        i_plant,
    output int unsigned o_reads,
    output int unsigned o_errors
);

  localparam int ADDR_W = $clog2(DEPTH);
  localparam int TILE_DEPTH = 128;

  // ===========================================================================
  // RAM
  // ===========================================================================
  logic              wr_en;
  logic [ADDR_W-1:0] wr_addr;
  logic [ WIDTH-1:0] wr_data;
  logic              rd_en;
  logic [ADDR_W-1:0] rd_addr;
  logic [ WIDTH-1:0] rd_data;

  mub_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .i_clk    (i_clk),
      .i_wr_en  (wr_en),
      .i_wr_addr(wr_addr),
      .i_wr_data(wr_data),
      .i_rd_en  (rd_en),
      .i_rd_addr(rd_addr),
      .o_rd_data(rd_data)
  );

  // ===========================================================================
  // Stimulus
  // ===========================================================================
  // Reads favour the next address and the same address in the next macro row,
  // which must not count as a collision.
  function automatic logic [ADDR_W-1:0] step(input logic [ADDR_W-1:0] addr, input int by);
    return ADDR_W'((int'(addr) + by) % DEPTH);
  endfunction

  always @(negedge i_clk) begin
    if (!i_rst_n) begin
      wr_en   = 1'b0;
      rd_en   = 1'b0;
      wr_addr = '0;
      rd_addr = '0;
      wr_data = '0;
    end else begin
      wr_en   = ($urandom_range(3) != 0);
      rd_en   = ($urandom_range(3) != 0);
      wr_addr = ADDR_W'($urandom_range(DEPTH - 1));
      for (int b = 0; b < WIDTH; b++) begin
        wr_data[b] = 1'($urandom_range(1));
      end
      case ($urandom_range(3))
        0:       rd_addr = step(wr_addr, 1);
        1:       rd_addr = step(wr_addr, TILE_DEPTH);
        default: rd_addr = ADDR_W'($urandom_range(DEPTH - 1));
      endcase
      if (rd_addr == wr_addr) begin
        rd_addr = step(wr_addr, 1);
      end

      if (i_plant) begin
        wr_en   = 1'b1;
        rd_en   = 1'b1;
        rd_addr = wr_addr;
        $display("planted collision at time %0t on address %0d in %m", $time, wr_addr);
      end
    end
  end

  // ===========================================================================
  // Reference contents and read check
  // ===========================================================================
  // The read of a planted collision is undefined, so it is not compared.
  logic [WIDTH-1:0] model    [DEPTH];
  logic [DEPTH-1:0] written;
  logic             check_r;
  logic [WIDTH-1:0] expect_r;
  logic [ADDR_W-1:0] addr_r;

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      written  <= '0;
      check_r  <= 1'b0;
      o_reads  <= 0;
      o_errors <= 0;
    end else begin
      if (check_r) begin
        o_reads <= o_reads + 1;
        if (rd_data !== expect_r) begin
          o_errors <= o_errors + 1;
          $display("ERROR: %m read %0d returned %h, expected %h", addr_r, rd_data, expect_r);
        end
      end
      check_r  <= rd_en && written[rd_addr] && !i_plant;
      expect_r <= model[rd_addr];
      addr_r   <= rd_addr;
      if (wr_en) begin
        model[wr_addr]   <= wr_data;
        written[wr_addr] <= 1'b1;
      end
    end
  end

endmodule
