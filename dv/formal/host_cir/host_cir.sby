# ==============================================================================
# host_cir.sby : APB completion with estimate wait states, inductive
# ==============================================================================

[options]
mode prove
depth 10
timeout 300

[engines]
smtbmc yices

[script]
read_slang ../../rtl/mub_pkg.sv ../../rtl/mub_reg_pkg.sv ../../rtl/mub_host_aoa.sv ../../rtl/mub_host_regs.sv formal_host_cir.sv --top formal_host_cir
prep -top formal_host_cir

[files]
formal_host_cir.sv
