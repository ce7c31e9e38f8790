-F tb_targets.f
mub_tb_fe_record.sv
