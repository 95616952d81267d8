# =============================================================================
# ryg_rls.sdc
# Timing constraints of every unit laid out at 64 MHz
# =============================================================================

set clock_period  15.625
set block_max     [expr {0.30 * $clock_period}]
set input_min     0.20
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
# A wire between two units is budgeted by the share of the period that its
# driving unit may take from the clock edge to its output port. The driver's
# output delay is the rest of the period and the receiver's input delay is the
# share, so the two add up to exactly one period. A path that passes through a
# unit from an input to an output gets the difference of the two shares.
proc set_port_budget {share patterns} {
  set period [get_property [get_clocks clk] period]
  foreach pattern $patterns {
    set outputs [get_ports -quiet -filter "direction == output" $pattern]
    set inputs  [get_ports -quiet -filter "direction == input" $pattern]
    if {[llength $outputs] > 0} {
      set_output_delay -clock clk -max [expr {(1.0 - $share) * $period}] $outputs
    }
    if {[llength $inputs] > 0} {
      set_input_delay -clock clk -max [expr {$share * $period}] $inputs
    }
  }
}

# Nearly every unit port is driven straight from a flop, so the driver keeps
# a quarter of the period for its clock tree, the flop and the wire.
set unit_inputs [all_inputs -no_clocks]
set_input_delay  -clock clk -max [expr {0.25 * $clock_period}] $unit_inputs
set_input_delay  -clock clk -min $input_min                    $unit_inputs
set_output_delay -clock clk -max [expr {0.75 * $clock_period}] [all_outputs]
set_output_delay -clock clk -min $output_min                   [all_outputs]

# Block ports, as in the block's own constraints
set block_inputs  [get_ports -quiet -filter "direction == input" {apb_* phy_* axi_*}]
set block_outputs [get_ports -quiet -filter "direction == output" {apb_* irq phy_* axi_*}]
if {[llength $block_inputs] > 0} {
  set_input_delay -clock clk -max $block_max $block_inputs
}
if {[llength $block_outputs] > 0} {
  set_output_delay -clock clk -max $block_max $block_outputs
}

# -----------------------------------------------------------------------------
# Top-level interfaces with logic behind the driving flop
# -----------------------------------------------------------------------------
# FIFO heads, read multiplexers and the window address select
set_port_budget 0.50 {
  queue_sweep_job queue_regs_cmpl queue_regs_cmpl_valid
  llr_hist_read_valid llr_hist_read_bin
  dlt_wr_record dlt_wr_window_addr dlt_wr_window_buffer
}

# Bank read multiplexers of the histogram, captured in a flop
set_port_budget 0.60 {hist_wr_read_data hist_llr_read_data}

# The abort masks the queue head on its way to the sweep controller, so the
# queue gets the 15% between the two shares for that gate.
set_port_budget 0.40 queue_sweep_job_valid

# A completion from the writer passes the queue to a flop of the sweep
# controller.
set_port_budget 0.50 queue_sweep_job_live

# The PHY's ready (30%, block budget) passes the sequencer to the DOUT start,
# which leaves the sequencer 15% and the delta engine the rest.
set_port_budget 0.45 seq_dlt_dout_start

# A job timeout is withdrawn by the delta engine's beat strobe of the same
# cycle, which leaves the sequencer 15% for that gate.
set_port_budget 0.40 seq_sweep_timeout

# The level table is read by the sweep controller's level select, which is a
# flop, and the entry is captured in a flop, so the sequencer takes half the
# period for the table multiplexer.
set_port_budget 0.75 seq_sweep_level_entry

# -----------------------------------------------------------------------------
# Delta engine parts
# -----------------------------------------------------------------------------
# Heads of the beat, page state and class FIFOs, after their read multiplexers
set_port_budget 0.30 {
  beat_valid beat_head beat head_valid head
  state_valid state_head class_valid class_head
}

# The cell stage joins the three heads into pops and the page state write in
# the same cycle, so its outputs get 60%, 30% of them for the join.
set_port_budget 0.60 {
  beat_pop state_pop class_pop pop
  write_valid write_pair write_word
}

# A truncated burst is found from the PHY's valid and last (30%) and the
# burst start (50%) in the same cycle.
set_port_budget 0.65 {trunc_valid trunc_tag trunc_beats}

# The engine ANDs the DOUT start (45%) with the stop into the burst start, and
# the burst start with the read context into the window allocation.
set_port_budget 0.50 burst_start
set_port_budget 0.55 alloc

# The end of a read is flagged by the flush (25%) in the count stage and then
# gates the dump request of the output stage.
set_port_budget 0.40 end_valid
set_port_budget 0.60 {dump_push dump_buffer dump_addr}

# The slot of an ending read is chosen by the engine from the slot table by
# the tag of the count stage.
set_port_budget 0.30 end_slot

# Per-level sums of the count stage
set_port_budget 0.60 end_counts

# Read only by the engine's checker, which is not built, so nothing follows
# these outputs.
set checker_outputs [get_ports -quiet -filter "direction == output" {
  beat_overflow fifo_overflow order_error protocol_error queue_overflow filling dumping
}]
if {[llength $checker_outputs] > 0} {
  set_output_delay -clock clk -max $output_min $checker_outputs
}

# -----------------------------------------------------------------------------
# Drive and load
# -----------------------------------------------------------------------------
set_driving_cell -lib_cell sg13g2_buf_2 $unit_inputs
set_load 0.02 [all_outputs]

# -----------------------------------------------------------------------------
# Reset
# -----------------------------------------------------------------------------
# A unit's rst_n is released by the block's reset synchronizer on a clock
# edge, so it carries the block's input budget. It is left untimed until the
# net has been buffered after placement, because its unbuffered fan-out would
# steer floorplan repair and timing-driven placement. The hook that restores
# it runs before clock tree synthesis.
set_input_delay -clock clk -max $block_max [get_ports rst_n]
set_false_path -from [get_ports rst_n]
