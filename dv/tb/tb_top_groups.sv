// =============================================================================
// tb_top_groups.sv : benches of the STS and AoA test groups
// =============================================================================

module tb_top_sts;
  tb_top #(.GROUP(1)) u_bench ();
endmodule

module tb_top_aoa;
  tb_top #(.GROUP(2)) u_bench ();
endmodule
