// =============================================================================
// mub_fp_first.sv : two-stage lowest-set-bit encoder
// =============================================================================

module mub_fp_first #(
    parameter int WIDTH = 129
) (
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic                     i_valid,
    input  logic [        WIDTH-1:0] i_bits,
    output logic                     o_valid,
    output logic                     o_found,
    output logic [$clog2(WIDTH)-1:0] o_index
);

  localparam int GROUP = 16;
  localparam int GROUPS = (WIDTH + GROUP - 1) / GROUP;
  localparam int INDEX_W = $clog2(WIDTH);
  localparam int GROUP_W = $clog2(GROUPS);

  logic [GROUPS*GROUP-1:0]      padded;
  logic [      GROUPS-1:0]      any_r;
  logic [      GROUPS-1:0][3:0] low_r;
  logic                         valid_r;

  assign padded = (GROUPS * GROUP)'(i_bits);

  // ===========================================================================
  // Stage 1: lowest bit inside each group of 16
  // ===========================================================================
  always_ff @(posedge i_clk) begin
    for (int group = 0; group < GROUPS; group++) begin
      any_r[group] <= |padded[group*GROUP+:GROUP];
      low_r[group] <= '0;
      for (int index = GROUP - 1; index >= 0; index--) begin
        if (padded[group*GROUP+index]) begin
          low_r[group] <= 4'(index);
        end
      end
    end
  end

  // ===========================================================================
  // Stage 2: lowest group with a bit set
  // ===========================================================================
  always_ff @(posedge i_clk) begin
    o_found <= |any_r;
    o_index <= '0;
    for (int group = GROUPS - 1; group >= 0; group--) begin
      if (any_r[group]) begin
        o_index <= INDEX_W'({GROUP_W'(group), low_r[group]});
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= 1'b0;
      o_valid <= 1'b0;
    end else begin
      valid_r <= i_valid;
      o_valid <= valid_r;
    end
  end

endmodule
