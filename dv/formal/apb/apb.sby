# ==============================================================================
# apb.sby : host APB4 responses, inductive
# ==============================================================================

[options]
mode prove
depth 4
timeout 300

[engines]
smtbmc yices

[script]
read_slang ../../rtl/mub_pkg.sv ../../rtl/mub_reg_pkg.sv ../../rtl/mub_host_aoa.sv ../../rtl/mub_host_regs.sv ../../rtl/mub_host_bank.sv ../../rtl/mub_host_seq.sv ../../rtl/mub_host_txs.sv ../../rtl/mub_host.sv formal_apb.sv --top formal_apb
prep -top formal_apb

[files]
formal_apb.sv
