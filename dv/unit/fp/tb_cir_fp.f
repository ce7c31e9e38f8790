-F ../../../rtl/common/common.f
-F ../../../rtl/macros/macros.f
-F ../../../rtl/cir/cir.f
-F ../../../rtl/fp/fp.f
tb_cir_fp.sv
