// =============================================================================
// mub_host_regs_sva.sv : APB4 proof properties as concurrent SVA
// =============================================================================

module mub_host_regs_sva (
    input logic        i_clk,
    input logic        i_rst_n,
    input logic        i_psel,
    input logic        i_penable,
    input logic        i_pwrite,
    input logic        out_of_reset_r,
    input logic        o_pready,
    input logic        o_pslverr,
    input logic [31:0] o_prdata
);

  f_no_wait :
  assert property (@(posedge i_clk) i_psel && i_penable && i_rst_n && out_of_reset_r |-> o_pready);

  f_read_data_zero :
  assert property (@(posedge i_clk) !(o_pready && !i_pwrite && !o_pslverr) |-> o_prdata == '0);

endmodule
