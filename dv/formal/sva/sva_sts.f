-F ../../unit/sts/tb_gen.f
mub_sts_gen_sva.sv
bind_sts.sv
