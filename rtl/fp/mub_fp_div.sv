// =============================================================================
// mub_fp_div.sv : pipelined restoring fraction divider
// =============================================================================

module mub_fp_div #(
    parameter int WIDTH  = 26,
    parameter int QUOT_W = 8
) (
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  logic              i_valid,
    input  logic [ WIDTH-1:0] i_num,
    input  logic [ WIDTH-1:0] i_den,
    output logic              o_valid,
    output logic [QUOT_W-1:0] o_quot
);

  // floor(num * 2^QUOT_W / den) for num <= den, one quotient bit per stage
  logic [QUOT_W:0]             valid_r;
  // The last stage's remainder and divisor are not needed
  // verilator lint_off UNUSEDSIGNAL
  logic [QUOT_W:0][   WIDTH:0] rem_r;
  logic [QUOT_W:0][ WIDTH-1:0] den_r;
  // verilator lint_on UNUSEDSIGNAL
  logic [QUOT_W:0][QUOT_W-1:0] quot_r;

  always_comb begin
    valid_r[0] = i_valid;
    rem_r[0]   = (WIDTH + 1)'(i_num);
    den_r[0]   = i_den;
    quot_r[0]  = '0;
  end

  for (genvar stage = 1; stage <= QUOT_W; stage++) begin : g_stage
    logic [WIDTH+1:0] doubled;
    logic [WIDTH+1:0] trial;

    assign doubled = {rem_r[stage-1], 1'b0};
    assign trial   = doubled - (WIDTH + 2)'(den_r[stage-1]);

    always_ff @(posedge i_clk) begin
      den_r[stage] <= den_r[stage-1];
      if (!trial[WIDTH+1]) begin
        rem_r[stage]  <= trial[WIDTH:0];
        quot_r[stage] <= {quot_r[stage-1][QUOT_W-2:0], 1'b1};
      end else begin
        rem_r[stage]  <= doubled[WIDTH:0];
        quot_r[stage] <= {quot_r[stage-1][QUOT_W-2:0], 1'b0};
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        valid_r[stage] <= 1'b0;
      end else begin
        valid_r[stage] <= valid_r[stage-1];
      end
    end
  end

  assign o_valid = valid_r[QUOT_W];
  assign o_quot  = quot_r[QUOT_W];

  // ===========================================================================
  // Assertions
  // ===========================================================================
  proper_fraction_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> i_num <= i_den);

endmodule
