-F ../../unit/host/tb_host.f
mub_host_bank_sva.sv
mub_host_bank_sts_sva.sv
mub_host_seq_sva.sv
mub_host_regs_sva.sv
bind_host.sv
