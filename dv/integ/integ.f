-F ../../rtl/common/common.f
-F ../../rtl/mub_top.f
-F ../../rtl/macros/macros.f
tb_integ.sv
