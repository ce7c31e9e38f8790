# ==============================================================================
# sts_gen.sby : STS chip buffer order, room and pace, inductive
# ==============================================================================

[options]
mode prove
depth 20
timeout 600

[engines]
smtbmc yices

[script]
read_slang ../../rtl/mub_pkg.sv mub_sts_sbox.sv ../../rtl/mub_sts_aes.sv ../../rtl/mub_sts_gen.sv formal_sts_gen.sv --top formal_sts_gen
prep -top formal_sts_gen

[files]
../common/mub_sts_sbox.sv
formal_sts_gen.sv
