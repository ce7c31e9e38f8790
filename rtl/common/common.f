mub_pkg.sv
mub_ram_1r1w.sv
