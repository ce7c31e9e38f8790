-F ../../../rtl/common/common.f
-F ../../../rtl/macros/macros.f
-F ../../../rtl/rx/rx.f
mub_rx_tb_pkg.sv
tb_mub_rx.sv
