# =============================================================================
# mub_top.sdc : baseband timing constraints at 332.8 MHz
# =============================================================================

# Times are in ps and loads in fF, the units of the ASAP7 libraries.

# -----------------------------------------------------------------------------
# Clock
# -----------------------------------------------------------------------------
set clock_period      3004.8
set setup_uncertainty 60.0
set hold_uncertainty  20.0

create_clock -name core_clk -period $clock_period [get_ports i_clk]
set_clock_uncertainty -setup $setup_uncertainty [get_clocks core_clk]
set_clock_uncertainty -hold  $hold_uncertainty  [get_clocks core_clk]

# -----------------------------------------------------------------------------
# Port budgets
# -----------------------------------------------------------------------------
# The same budgets serve the top and each unit synthesized alone, so every
# input other than the clock, and every output, is constrained.
set input_max       [expr {0.30 * $clock_period}]
set input_min       50.0
set output_max      [expr {0.30 * $clock_period}]
set output_min      -20.0
set reset_input_max [expr {0.10 * $clock_period}]
set output_load     3.0

set data_inputs  [all_inputs -no_clocks]
set data_outputs [all_outputs]

set_input_delay  -max $input_max  -clock core_clk $data_inputs
set_input_delay  -min $input_min  -clock core_clk $data_inputs
set_output_delay -max $output_max -clock core_clk $data_outputs
set_output_delay -min $output_min -clock core_clk $data_outputs

# The synchronous reset fans out to every control register. Its source is a
# reset synchronizer placed at the block edge, so it gets a short input budget
# and leaves most of the period for the buffer tree.
set_input_delay  -max $reset_input_max -clock core_clk [get_ports i_rst_n]

# -----------------------------------------------------------------------------
# Drive and load
# -----------------------------------------------------------------------------
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load $output_load $data_outputs

# Nets are held to 16 readers so that the netlist carries its buffer trees
# and times close to its layout before placement.
set_max_fanout 16 [current_design]
