-F ../../unit/rx/tb_mub_rx.f
mub_rx_buf_sva.sv
mub_rx_sva.sv
bind_rx.sv
