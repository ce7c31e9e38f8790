tb_gate_xstart.sv
