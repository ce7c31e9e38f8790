mub_rx_pkg.sv
mub_rx_ccdm.sv
mub_rx_demap.sv
mub_rx_parse.sv
mub_rx_buf.sv
mub_rx.sv
