mub_sts_sbox.sv
mub_sts_aes.sv
mub_sts_gen.sv
mub_sts_corr.sv
mub_sts_fp.sv
mub_sts.sv
