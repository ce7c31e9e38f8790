mub_sts_sbox.sv
mub_sts_aes.sv
