# =============================================================================
# ryg_rls.sdc
# Timing constraints of every unit laid out at 64 MHz
# =============================================================================

set clock_period  15.625
set input_max     [expr {0.30 * $clock_period}]
set input_min     0.20
set output_max    [expr {0.30 * $clock_period}]
set output_min    0.20

# -----------------------------------------------------------------------------
# Clock
# -----------------------------------------------------------------------------
create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty -setup 0.25 [get_clocks clk]

# Jitter does not reach a hold check, which compares one edge with itself, so
# hold keeps only a margin for variation beyond the two corners. With the
# setup figure on hold, the repair of the writer stopped at its buffer limit.
set_clock_uncertainty -hold 0.10 [get_clocks clk]
set_clock_transition 0.15 [get_clocks clk]

# -----------------------------------------------------------------------------
# Port budgets
# -----------------------------------------------------------------------------
set unit_inputs [all_inputs -no_clocks]
set_input_delay  -clock clk -max $input_max  $unit_inputs
set_input_delay  -clock clk -min $input_min  $unit_inputs
set_output_delay -clock clk -max $output_max [all_outputs]
set_output_delay -clock clk -min $output_min [all_outputs]

set_driving_cell -lib_cell sg13g2_buf_2 $unit_inputs
set_load 0.02 [all_outputs]

# -----------------------------------------------------------------------------
# Reset
# -----------------------------------------------------------------------------
# A unit's rst_n is released by the block's reset synchronizer on a clock
# edge, so it carries the same budget as data. It is left untimed until the
# net has been buffered after placement, because its unbuffered fan-out would
# steer floorplan repair and timing-driven placement. The hook that restores
# it runs before clock tree synthesis.
set_false_path -from [get_ports rst_n]
