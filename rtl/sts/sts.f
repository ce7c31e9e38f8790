mub_sts_sbox.sv
mub_sts_aes.sv
mub_sts_gen.sv
