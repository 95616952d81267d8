# =============================================================================
# pnr_synth.tcl
# Synthesis of one unit for the layout flow
# =============================================================================
#
# Run as: gatesyn tools/pnr_synth.tcl key value ..
# Keys: top, filelist, extra, define, reset, sdc, out, threads, effort.

# -----------------------------------------------------------------------------
# Arguments
# -----------------------------------------------------------------------------
array set opt {
  top      {}
  filelist {}
  extra    {}
  define   {}
  reset    {}
  sdc      {}
  out      {}
  threads  4
  effort   medium
}
set required {top filelist sdc out}
set script   pnr_synth
source [file join [file dirname [info script]] synth_read.tcl]

# -----------------------------------------------------------------------------
# Constraints and synthesis
# -----------------------------------------------------------------------------
read_sdc $opt(sdc)
synthesize -effort $opt(effort)

# -----------------------------------------------------------------------------
# Netlist and figures
# -----------------------------------------------------------------------------
file mkdir $opt(out)
write_netlist -flat [file join $opt(out) $opt(top).v]
report_results                             > [file join $opt(out) results.txt]
report_estimate -path_count 4              > [file join $opt(out) estimate.txt]
report_cell_usage -flat                    > [file join $opt(out) cells.txt]

set cells       [get_cells *]
set macro_count 0
set total_area  0.0
foreach cell $cells {
  set total_area [expr {$total_area + [get_property $cell area]}]
  if {[get_property $cell is_macro]} {
    incr macro_count
  }
}

set channel [open [file join $opt(out) summary.txt] w]
foreach row [list \
  [list "Top"                      $opt(top)] \
  [list "Cells, macros included"   [llength $cells]] \
  [list "Macros"                   $macro_count] \
  [list "Cell area (um2)"          [format %.1f $total_area]] \
  [list "Setup slack, netlist (ns)" [format %.3f [worst_slack -max]]]] {
  set text [format "%-36s %s" {*}$row]
  puts $channel $text
  puts $text
}
close $channel
