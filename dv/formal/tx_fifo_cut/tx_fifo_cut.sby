# ==============================================================================
# tx_fifo_cut.sby : packet FIFO cut at full size, inductive
# ==============================================================================

[options]
mode prove
depth 6
timeout 300

[engines]
smtbmc yices

[script]
read_slang ../../rtl/mub_pkg.sv mub_ram_1r1w.sv ../../rtl/mub_tx_fifo.sv formal_tx_fifo_cut.sv --top formal_tx_fifo_cut
prep -top formal_tx_fifo_cut

[files]
../common/mub_ram_1r1w.sv
formal_tx_fifo_cut.sv
