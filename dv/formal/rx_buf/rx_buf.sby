# ==============================================================================
# rx_buf.sby : RX buffer packet order, bounded
# ==============================================================================

[options]
mode bmc
depth 22
timeout 600

[engines]
smtbmc bitwuzla

[script]
read_slang ../../rtl/mub_pkg.sv ../../rtl/mub_rx_pkg.sv mub_ram_1r1w.sv ../../rtl/mub_rx_buf.sv formal_rx_buf.sv --top formal_rx_buf
prep -top formal_rx_buf

[files]
../common/mub_ram_1r1w.sv
formal_rx_buf.sv
