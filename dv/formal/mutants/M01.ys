# =============================================================================
# M01.ys : acq CORDIC reset value of add_r, sequential equivalence
# =============================================================================
# Builds a miter of the two modules whose one output is set when any output
# differs, starting from the state that one reset clock gives (reset stays a
# free input on every later clock). prove.py writes it as AIGER and runs ABC's
# dprove on it: register correspondence, retiming and k-step induction, which
# decide it in seconds where a plain PDR run took minutes. Undefined bits
# become free inputs of their own in each copy, so they can only make the
# proof fail, never pass.

plugin -i slang
read_slang --ignore-assertions @ROOT@/rtl/common/mub_pkg.sv @ROOT@/rtl/acq/mub_acq_pkg.sv @ROOT@/rtl/acq/mub_acq_cordic.sv @MUTANT@ --top mub_acq_cordic --top mub_acq_cordic_mutant
proc
miter -equiv -flatten mub_acq_cordic mub_acq_cordic_mutant miter
hierarchy -top miter
flatten
opt_clean
sim -clock in_i_clk -resetn in_i_rst_n -rstlen 1 -n 1 -w miter
prep -top miter
async2sync
check -assert
memory_map
opt -fast
techmap
opt -fast
dffunmap
aigmap
opt_clean
setundef -undriven -anyseq
setundef -anyseq
stat
write_aiger -zinit miter.aig
