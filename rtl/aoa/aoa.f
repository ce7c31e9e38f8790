mub_aoa_cordic.sv
mub_aoa_sqrt.sv
mub_aoa_phase.sv
mub_aoa_cal.sv
mub_aoa.sv
