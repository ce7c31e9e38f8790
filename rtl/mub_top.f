-F host/host.f
-F tx/tx.f
-F fe/fe.f
-F acq/acq.f
-F cir/cir.f
-F fp/fp.f
-F rake/rake.f
-F aoa/aoa.f
-F rx/rx.f
top/mub_top.sv
