// =============================================================================
// bind_aoa.sv : proof properties bound into the AoA unit
// =============================================================================

bind mub_aoa mub_aoa_sva u_formal_sva (.*, .cal_add(u_cal.add));
