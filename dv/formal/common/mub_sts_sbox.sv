// =============================================================================
// mub_sts_sbox.sv : formal model of the AES S-box, free output
// =============================================================================

module mub_sts_sbox (
    input  logic [7:0] i_byte,
    output logic [7:0] o_byte
);

  // Every substitution is an arbitrary byte, so the core's results are free
  // and a proof holds for any block the cipher could give
  (* anyseq *) logic [7:0] free_byte;

  assign o_byte = free_byte;

endmodule
