# ==============================================================================
# host_sts.sby : STS key and counter banks, inductive
# ==============================================================================

[options]
mode prove
depth 6
timeout 300

[engines]
smtbmc yices

[script]
read_slang ../../rtl/mub_pkg.sv ../../rtl/mub_reg_pkg.sv ../../rtl/mub_host_bank.sv formal_host_sts.sv --top formal_host_sts
prep -top formal_host_sts

[files]
formal_host_sts.sv
