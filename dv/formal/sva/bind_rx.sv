// =============================================================================
// bind_rx.sv : proof properties bound into the receive back end
// =============================================================================

bind mub_rx_buf mub_rx_buf_sva u_formal_sva (.*);
bind mub_rx mub_rx_sva u_formal_rx_sva (.*);
