# ==============================================================================
# rf_pins.ys : RF control pins of mub_top straight from flops
# ==============================================================================

# Elaborated flat, without any optimization that could move logic
read_slang --ignore-assertions -F rtl/common/common.f -F rtl/macros/macros.f -F rtl/mub_top.f --top mub_top
hierarchy -top mub_top
proc
flatten
opt_clean -purge

# Exactly one driver per pin, and that driver the Q output of a flop
select -assert-count 1 w:o_rf_tx_en %ci1 c:* %i
select -assert-count 1 w:o_rf_tx_en %ci1:+[Q] t:$dff t:$sdff %u %i
select -assert-count 1 w:o_rf_rx_en %ci1 c:* %i
select -assert-count 1 w:o_rf_rx_en %ci1:+[Q] t:$dff t:$sdff %u %i
select -assert-count 1 w:o_ant_sel %ci1 c:* %i
select -assert-count 1 w:o_ant_sel %ci1:+[Q] t:$dff t:$sdff %u %i
