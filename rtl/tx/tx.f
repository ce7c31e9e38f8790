-F ../sts/sts.f
mub_tx_fifo.sv
mub_tx_bits.sv
mub_tx_ccdm.sv
mub_tx_spread.sv
mub_tx.sv
