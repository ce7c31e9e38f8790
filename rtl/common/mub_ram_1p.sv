// =============================================================================
// mub_ram_1p.sv : one-port RAM wrapper
// =============================================================================

module mub_ram_1p #(
  parameter int DEPTH = 256,
  parameter int WIDTH = 32
) (
  input  logic                     i_clk,
  input  logic                     i_en,
  input  logic                     i_wr,
  input  logic [$clog2(DEPTH)-1:0] i_addr,
  input  logic [WIDTH-1:0]         i_wr_data,
  output logic [WIDTH-1:0]         o_rd_data
);

  localparam int ADDR_W     = $clog2(DEPTH);
  localparam int FLOP_BITS  = 4096;
  localparam int TILE_DEPTH = 256;
  localparam int TILE_WIDTH = 32;
  localparam int TILE_AW    = 8;
  localparam int ROWS       = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
  localparam int COLS       = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
  localparam int ROW_W      = (ROWS > 1) ? $clog2(ROWS) : 1;

  if (DEPTH * WIDTH <= FLOP_BITS) begin : g_flops

    // ==========================================================================
    // Small array in flops
    // ==========================================================================
    logic [WIDTH-1:0] mem_r [DEPTH];

    always_ff @(posedge i_clk) begin
      if (i_en && i_wr) begin
        mem_r[i_addr] <= i_wr_data;
      end
      if (i_en && !i_wr) begin
        o_rd_data <= mem_r[i_addr];
      end
    end

  end else begin : g_macro

    // ==========================================================================
    // Tiles of 256 x 32 single-port macros
    // ==========================================================================
    logic [TILE_AW-1:0]         tile_addr;
    logic [ROW_W-1:0]           row_sel;
    logic [ROW_W-1:0]           rd_row_r;
    logic [COLS*TILE_WIDTH-1:0] wr_wide;
    logic [COLS*TILE_WIDTH-1:0] rd_wide [2**ROW_W];

    if (ROWS > 1) begin : g_rows
      assign row_sel   = i_addr[ADDR_W-1:TILE_AW];
      assign tile_addr = i_addr[TILE_AW-1:0];
    end else begin : g_one_row
      assign row_sel   = '0;
      assign tile_addr = TILE_AW'(i_addr);
    end

    assign wr_wide = (COLS * TILE_WIDTH)'(i_wr_data);

    always_ff @(posedge i_clk) begin
      if (i_en && !i_wr) begin
        rd_row_r <= row_sel;
      end
    end

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      for (genvar col = 0; col < COLS; col++) begin : g_col
        fakeram7_256x32 u_tile (
          .clk    (i_clk),
          .ce_in  (i_en && (row_sel == ROW_W'(row))),
          .we_in  (i_wr),
          .addr_in(tile_addr),
          .wd_in  (wr_wide[col*TILE_WIDTH+:TILE_WIDTH]),
          .rd_out (rd_wide[row][col*TILE_WIDTH+:TILE_WIDTH])
        );
      end
    end

    for (genvar row = ROWS; row < 2**ROW_W; row++) begin : g_pad
      assign rd_wide[row] = '0;
    end

    assign o_rd_data = rd_wide[rd_row_r][WIDTH-1:0];

  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
  // The enable is X before the user's reset has been clocked in, so only a known enable is checked
  addr_range_a : assert property (@(posedge i_clk) (i_en === 1'b1) |-> 32'(i_addr) < DEPTH);

endmodule
