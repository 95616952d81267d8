# =============================================================================
# layout_figures.tcl
# Slack per corner, unrouted nets and supply connectivity
# =============================================================================

set report [file join $::env(REPORTS_DIR) 6_layout_figures.rpt]
set channel [open $report w]

# -----------------------------------------------------------------------------
# Worst slack per corner
# -----------------------------------------------------------------------------
foreach corner {slow fast} {
  puts $channel [format "slack %-4s setup %.4f" $corner [worst_slack -max -corner $corner]]
  puts $channel [format "slack %-4s hold  %.4f" $corner [worst_slack -min -corner $corner]]
}

# -----------------------------------------------------------------------------
# Signal nets without wires
# -----------------------------------------------------------------------------
set signal_nets 0
set open_nets   0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] ni {SIGNAL CLOCK RESET}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] eq "NULL"} {
    incr open_nets
    puts $channel "unrouted [$net getName]"
  }
}
puts $channel "nets signal $signal_nets"
puts $channel "nets unrouted $open_nets"

# -----------------------------------------------------------------------------
# Supply nets, macro pins included
# -----------------------------------------------------------------------------
foreach net {VDD VSS} {
  if {[catch {check_power_grid -net $net}]} {
    puts $channel "supply $net open"
  } else {
    puts $channel "supply $net connected"
  }
}
close $channel
