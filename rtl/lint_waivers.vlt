// =============================================================================
// lint_waivers.vlt : Verilator lint waivers, each with its reason
// =============================================================================

`verilator_config

// The package holds constants for every unit, so any one build leaves some unused
lint_off -rule UNUSEDPARAM -file "*/mub_pkg.sv"

// Struct members named after C library calls (abort) are mangled by Verilator and never clash
lint_off -rule SYMRSVDWORD -file "*/mub_pkg.sv"
