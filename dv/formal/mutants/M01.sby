# =============================================================================
# M01.sby : acq CORDIC reset value of add_r, sequential equivalence
# =============================================================================
# Both versions start from the state that one reset clock gives, and the
# miter asserts that every output matches on every later clock for any input,
# reset included. PDR proves it unbounded.

[options]
mode prove

[engines]
abc pdr

[script]
plugin -i slang
read_slang --ignore-assertions @ROOT@/rtl/common/mub_pkg.sv @ROOT@/rtl/acq/mub_acq_pkg.sv @ROOT@/rtl/acq/mub_acq_cordic.sv @MUTANT@ --top mub_acq_cordic --top mub_acq_cordic_mutant
proc
miter -equiv -flatten -make_assert mub_acq_cordic mub_acq_cordic_mutant miter
hierarchy -top miter
flatten
opt_clean
sim -clock in_i_clk -resetn in_i_rst_n -rstlen 1 -n 1 -w miter
prep -top miter
