-F ../../../rtl/common/common.f
-F ../../../rtl/macros/macros.f
-F ../../../rtl/cir/cir.f
tb_cir.sv
