mub_rake_pkg.sv
mub_rake_store.sv
mub_rake_center.sv
mub_rake_finger.sv
mub_rake_mrc.sv
mub_rake_cordic.sv
mub_rake_track.sv
mub_rake.sv
