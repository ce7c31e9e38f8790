-F ../../../rtl/common/common.f
-F ../../../rtl/macros/macros.f
-F ../../../rtl/tx/tx.f
tb_mub_tx.sv
