mub_cir_pkg.sv
mub_cir_delay.sv
mub_cir_ctrl.sv
mub_cir_map.sv
mub_cir_bank.sv
mub_cir_mag.sv
mub_cir_sort.sv
mub_cir_scan.sv
mub_cir_read.sv
mub_cir.sv
