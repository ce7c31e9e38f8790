mub_acq_pkg.sv
mub_acq_lane_delay.sv
mub_acq_golay.sv
mub_acq_metric.sv
mub_acq_track.sv
mub_acq_cordic.sv
mub_acq_freq.sv
mub_acq_ctrl.sv
mub_acq.sv
