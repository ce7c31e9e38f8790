-F ../../unit/tx/tb_mub_tx.f
mub_tx_fifo_sva.sv
bind_tx.sv
