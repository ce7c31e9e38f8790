-F ../../../rtl/common/common.f
-F ../../../rtl/macros/macros.f
-F ../../../rtl/fe/fe.f
-F ../../../rtl/acq/acq.f
tb_mub_acq.sv
