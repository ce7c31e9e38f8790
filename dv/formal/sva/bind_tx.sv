// =============================================================================
// bind_tx.sv : proof properties bound into the transmit path
// =============================================================================

bind mub_tx_fifo mub_tx_fifo_sva #(.PTR_W(PTR_W)) u_formal_sva (.*);
