# ==============================================================================
# rx_stream.sby : RX stream output stage, inductive
# ==============================================================================

[options]
mode prove
depth 8
timeout 300

[engines]
smtbmc yices

[script]
read_slang -DFORMAL_STREAM ../../rtl/mub_pkg.sv ../../rtl/mub_rx_pkg.sv mub_ram_1r1w.sv ../../rtl/mub_rx_buf.sv formal_rx_buf.sv --top formal_rx_buf
prep -top formal_rx_buf

[files]
../common/mub_ram_1r1w.sv
../rx_buf/formal_rx_buf.sv
