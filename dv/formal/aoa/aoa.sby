# ==============================================================================
# aoa.sby : AoA result timing, calibration run and antenna swap, inductive
# ==============================================================================

[options]
mode prove
depth 4
timeout 300

[engines]
smtbmc yices

[script]
read_slang ../../rtl/mub_pkg.sv ../../rtl/mub_aoa_cordic.sv ../../rtl/mub_aoa_sqrt.sv ../../rtl/mub_aoa_phase.sv ../../rtl/mub_aoa_cal.sv ../../rtl/mub_aoa.sv formal_aoa.sv --top formal_aoa
prep -top formal_aoa

[files]
formal_aoa.sv
