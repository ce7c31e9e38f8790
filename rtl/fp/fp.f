mub_fp_bias_pkg.sv
mub_fp_first.sv
mub_fp_div.sv
mub_fp.sv
