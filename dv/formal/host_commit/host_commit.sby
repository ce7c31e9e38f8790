# ==============================================================================
# host_commit.sby : bank commit and generation, inductive
# ==============================================================================

[options]
mode prove
depth 12
timeout 300

[engines]
smtbmc yices

[script]
read_slang ../../rtl/mub_pkg.sv ../../rtl/mub_reg_pkg.sv ../../rtl/mub_host_bank.sv ../../rtl/mub_host_seq.sv formal_host_commit.sv --top formal_host_commit
prep -top formal_host_commit

[files]
formal_host_commit.sv
