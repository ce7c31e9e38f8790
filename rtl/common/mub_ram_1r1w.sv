// =============================================================================
// mub_ram_1r1w.sv : one-read one-write RAM wrapper
// =============================================================================

module mub_ram_1r1w #(
  parameter int DEPTH = 128,
  parameter int WIDTH = 64
) (
  input  logic                     i_clk,
  input  logic                     i_wr_en,
  input  logic [$clog2(DEPTH)-1:0] i_wr_addr,
  input  logic [WIDTH-1:0]         i_wr_data,
  input  logic                     i_rd_en,
  input  logic [$clog2(DEPTH)-1:0] i_rd_addr,
  output logic [WIDTH-1:0]         o_rd_data
);

  localparam int ADDR_W     = $clog2(DEPTH);
  localparam int FLOP_BITS  = 4096;
  localparam int TILE_DEPTH = 128;
  localparam int TILE_WIDTH = 64;
  localparam int TILE_AW    = 7;
  localparam int ROWS       = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
  localparam int COLS       = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
  localparam int ROW_W      = (ROWS > 1) ? $clog2(ROWS) : 1;

  if (DEPTH * WIDTH <= FLOP_BITS) begin : g_flops

    // ==========================================================================
    // Small array in flops
    // ==========================================================================
    logic [WIDTH-1:0] mem_r [DEPTH];

    always_ff @(posedge i_clk) begin
      if (i_wr_en) begin
        mem_r[i_wr_addr] <= i_wr_data;
      end
      if (i_rd_en) begin
        o_rd_data <= mem_r[i_rd_addr];
      end
    end

  end else begin : g_macro

    // ==========================================================================
    // Tiles of 128 x 64 register-file macros
    // ==========================================================================
    logic [TILE_AW-1:0]        wr_tile_addr;
    logic [TILE_AW-1:0]        rd_tile_addr;
    logic [ROW_W-1:0]          wr_row;
    logic [ROW_W-1:0]          rd_row;
    logic [ROW_W-1:0]          rd_row_r;
    logic [COLS*TILE_WIDTH-1:0] wr_wide;
    logic [COLS*TILE_WIDTH-1:0] rd_wide [2**ROW_W];

    if (ROWS > 1) begin : g_rows
      assign wr_row       = i_wr_addr[ADDR_W-1:TILE_AW];
      assign rd_row       = i_rd_addr[ADDR_W-1:TILE_AW];
      assign wr_tile_addr = i_wr_addr[TILE_AW-1:0];
      assign rd_tile_addr = i_rd_addr[TILE_AW-1:0];
    end else begin : g_one_row
      assign wr_row       = '0;
      assign rd_row       = '0;
      assign wr_tile_addr = TILE_AW'(i_wr_addr);
      assign rd_tile_addr = TILE_AW'(i_rd_addr);
    end

    assign wr_wide = (COLS * TILE_WIDTH)'(i_wr_data);

    always_ff @(posedge i_clk) begin
      if (i_rd_en) begin
        rd_row_r <= rd_row;
      end
    end

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      for (genvar col = 0; col < COLS; col++) begin : g_col
        fakeregfile_128x64 u_tile (
          .rclk      (i_clk),
          .ren_in    (i_rd_en && (rd_row == ROW_W'(row))),
          .raddr_in  (rd_tile_addr),
          .rdata_out (rd_wide[row][col*TILE_WIDTH+:TILE_WIDTH]),
          .wclk      (i_clk),
          .wen_in    (i_wr_en && (wr_row == ROW_W'(row))),
          .waddr_in  (wr_tile_addr),
          .wdata_in  (wr_wide[col*TILE_WIDTH+:TILE_WIDTH]),
          .wmask_in  ({TILE_WIDTH{1'b1}})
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
  // Enables are X before the users' reset has been clocked in, so only a known enable is checked
  wr_range_a : assert property (@(posedge i_clk) (i_wr_en === 1'b1) |-> 32'(i_wr_addr) < DEPTH);
  rd_range_a : assert property (@(posedge i_clk) (i_rd_en === 1'b1) |-> 32'(i_rd_addr) < DEPTH);

  // Read and write on one address in one clock. The macro leaves that read
  // undefined and the flops return the old word, so both builds refuse it. The
  // wrapper has no reset, and every user holds both enables low in reset.
  collision_a : assert property (@(posedge i_clk)
      (i_wr_en === 1'b1) && (i_rd_en === 1'b1) |-> i_wr_addr != i_rd_addr);

endmodule
