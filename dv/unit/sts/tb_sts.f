-F ../../../rtl/common/common.f
-F ../../../rtl/sts/sts.f
tb_mub_sts.sv
