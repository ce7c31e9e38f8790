-F ../../../rtl/common/common.f
-F ../../../rtl/host/host.f
tb_host_pkg.sv
tb_host.sv
