# ==============================================================================
# rx_abort.sby : receive back-end abort progress, bounded
# ==============================================================================

[options]
mode bmc
depth 56
timeout 600

[engines]
smtbmc bitwuzla

[script]
read_slang --blackboxed-module mub_rx_ccdm --blackboxed-module mub_rx_demap --blackboxed-module mub_rx_parse ../../rtl/mub_pkg.sv ../../rtl/mub_rx_pkg.sv mub_ram_1r1w.sv ../../rtl/mub_rx_ccdm.sv ../../rtl/mub_rx_demap.sv ../../rtl/mub_rx_parse.sv ../../rtl/mub_rx_buf.sv ../../rtl/mub_rx.sv formal_rx_abort.sv --top formal_rx_abort
prep -top formal_rx_abort
cutpoint -blackbox

[files]
../common/mub_ram_1r1w.sv
formal_rx_abort.sv
