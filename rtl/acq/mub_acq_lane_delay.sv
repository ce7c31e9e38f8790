// =============================================================================
// mub_acq_lane_delay.sv : sample delay across the three lanes
// =============================================================================

module mub_acq_lane_delay
  import mub_pkg::*;
#(
    parameter int SAMPLES = 2,
    parameter int WIDTH   = 16,
    parameter bit USE_RAM = 1'b0
) (
    input  logic                   i_clk,
    // Only the RAM address counter is reset
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                   i_rst_n,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [LANES*WIDTH-1:0] i_data,
    output logic [LANES*WIDTH-1:0] o_data
);

  localparam int CLOCKS = SAMPLES / LANES;
  localparam int ROTATE = SAMPLES % LANES;
  localparam int BUS_W = LANES * WIDTH;

  logic [BUS_W-1:0] cur;

  // ===========================================================================
  // Whole clocks
  // ===========================================================================
  if (CLOCKS == 0) begin : g_none

    assign cur = i_data;

  end else if (USE_RAM) begin : g_ram

    // Read CLOCKS-1 entries behind the write, so the read clock adds the last one
    localparam int DEPTH = 2 ** $clog2(CLOCKS);
    localparam int ADDR_W = $clog2(DEPTH);

    logic [ADDR_W-1:0] wr_addr_r;
    logic [ADDR_W-1:0] rd_addr;
    logic              run_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        wr_addr_r <= '0;
        run_r     <= 1'b0;
      end else begin
        wr_addr_r <= wr_addr_r + 1'b1;
        run_r     <= 1'b1;
      end
    end

    assign rd_addr = wr_addr_r - ADDR_W'(CLOCKS - 1);

    mub_ram_1r1w #(
        .DEPTH(DEPTH),
        .WIDTH(BUS_W)
    ) u_ram (
        .i_clk    (i_clk),
        .i_wr_en  (run_r && i_rst_n),
        .i_wr_addr(wr_addr_r),
        .i_wr_data(i_data),
        .i_rd_en  (run_r && i_rst_n),
        .i_rd_addr(rd_addr),
        .o_rd_data(cur)
    );

    same_addr_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) rd_addr != wr_addr_r);

  end else begin : g_flops

    logic [BUS_W-1:0] line_r[CLOCKS];

    always_ff @(posedge i_clk) begin
      line_r[0] <= i_data;
      for (int i = 1; i < CLOCKS; i++) begin
        line_r[i] <= line_r[i-1];
      end
    end

    assign cur = line_r[CLOCKS-1];

  end

  // ===========================================================================
  // Lane rotation
  // ===========================================================================
  if (ROTATE == 0) begin : g_aligned

    assign o_data = cur;

  end else begin : g_rotate

    logic [BUS_W-1:0] prev_r;

    always_ff @(posedge i_clk) begin
      prev_r <= cur;
    end

    always_comb begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (lane >= ROTATE) begin
          o_data[lane*WIDTH+:WIDTH] = cur[(lane-ROTATE)*WIDTH+:WIDTH];
        end else begin
          o_data[lane*WIDTH+:WIDTH] = prev_r[(lane-ROTATE+LANES)*WIDTH+:WIDTH];
        end
      end
    end

  end

endmodule
