-F ../../../rtl/common/common.f
-F ../../../rtl/fe/fe.f
tb_mub_fe.sv
