mub_fe_sin_rom.sv
mub_fe_dc.sv
mub_fe_nco.sv
mub_fe_agc.sv
mub_fe.sv
