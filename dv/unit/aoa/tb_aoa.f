-F ../../../rtl/common/common.f
-F ../../../rtl/aoa/aoa.f
tb_mub_aoa.sv
