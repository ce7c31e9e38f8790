-F ../../rtl/common/common.f
-F ../../rtl/mub_top.f
-F ../../rtl/macros/macros.f
mub_tb_regs_pkg.sv
mub_tb_dev_if.sv
mub_tb_device.sv
mub_tb_pkg.sv
mub_tb_rx_pkg.sv
+incdir+.
tb_top.sv
tb_top_groups.sv
