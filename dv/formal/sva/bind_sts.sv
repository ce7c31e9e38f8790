// =============================================================================
// bind_sts.sv : proof properties bound into the STS generator
// =============================================================================

bind mub_sts_gen mub_sts_gen_sva u_formal_sva (
    .i_clk    (i_clk),
    .i_rst_n  (i_rst_n),
    .i_start  (i_start),
    .i_stop   (i_stop),
    .i_seg    (i_seg),
    .v        (i_sts.v),
    .o_valid  (o_valid),
    .o_chip   (o_chip),
    .i_take   (i_take),
    .o_busy   (o_busy),
    .aes_start(aes_start),
    .aes_done (aes_done),
    .aes_block(aes_block),
    .aes_in   ({v_high_r, count_r})
);
