mub_reg_pkg.sv
mub_host_aoa.sv
mub_host_regs.sv
mub_host_bank.sv
mub_host_seq.sv
mub_host_txs.sv
mub_host.sv
