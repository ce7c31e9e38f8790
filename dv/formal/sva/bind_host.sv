// =============================================================================
// bind_host.sv : proof properties bound into the host unit
// =============================================================================

bind mub_host_bank mub_host_bank_sva u_formal_sva (.*);
bind mub_host_bank mub_host_bank_sts_sva u_formal_sts_sva (.*);
bind mub_host_seq mub_host_seq_sva u_formal_sva (.*);
bind mub_host_regs mub_host_regs_sva u_formal_sva (.*);
