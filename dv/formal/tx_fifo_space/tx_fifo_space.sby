# ==============================================================================
# tx_fifo_space.sby : packet FIFO held words, bounded
# ==============================================================================

[options]
mode bmc
depth 10
timeout 600

[engines]
smtbmc yices

[script]
read_slang -DFORMAL_SPACE ../../rtl/mub_pkg.sv mub_ram_1r1w.sv ../../rtl/mub_tx_fifo.sv formal_tx_fifo.sv --top formal_tx_fifo
prep -top formal_tx_fifo
memory_map
opt -fast

[files]
../common/mub_ram_1r1w.sv
../tx_fifo/formal_tx_fifo.sv
