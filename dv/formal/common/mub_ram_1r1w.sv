// =============================================================================
// mub_ram_1r1w.sv : formal model of the 1R1W RAM wrapper
// =============================================================================

module mub_ram_1r1w #(
    parameter int DEPTH = 128,
    parameter int WIDTH = 64
) (
    input  logic                     i_clk,
    input  logic                     i_wr_en,
    input  logic [$clog2(DEPTH)-1:0] i_wr_addr,
    input  logic [        WIDTH-1:0] i_wr_data,
    input  logic                     i_rd_en,
    input  logic [$clog2(DEPTH)-1:0] i_rd_addr,
    output logic [        WIDTH-1:0] o_rd_data
);

  // A read of the address written in the same clock returns an arbitrary
  // word, which stands for the X of the macro model
  (* anyseq *) logic [WIDTH-1:0] collision_data;

  logic [WIDTH-1:0] mem_r[DEPTH];

  always_ff @(posedge i_clk) begin
    if (i_wr_en) begin
      mem_r[i_wr_addr] <= i_wr_data;
    end
    if (i_rd_en) begin
      o_rd_data <= (i_wr_en && (i_wr_addr == i_rd_addr)) ? collision_data : mem_r[i_rd_addr];
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_wr_en) assert (32'(i_wr_addr) < DEPTH);
    if (i_rd_en) assert (32'(i_rd_addr) < DEPTH);
  end

endmodule
