-F ../../../rtl/common/common.f
-F ../../../rtl/macros/macros.f
-F ../../../rtl/rake/rake.f
rake_frame.sv
tb_rake.sv
