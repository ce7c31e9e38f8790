-F ../../../rtl/common/common.f
-F ../../../rtl/macros/macros.f
tb_ram_lane.sv
tb_mub_ram_1r1w.sv
