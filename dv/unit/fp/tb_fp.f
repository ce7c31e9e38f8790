-F ../../../rtl/common/common.f
-F ../../../rtl/fp/fp.f
tb_fp.sv
