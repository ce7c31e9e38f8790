-F ../../unit/aoa/tb_aoa.f
mub_aoa_sva.sv
bind_aoa.sv
