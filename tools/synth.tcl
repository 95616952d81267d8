# =============================================================================
# synth.tcl
# Full-size synthesis and timing at the slow corner
# =============================================================================
#
# Run as: gatesyn tools/synth.tcl key value ..
# Keys: top, filelist, extra (sources read after the list), define, reset, sdc,
# out, threads, effort, derate, paths. The PDK is found through PDK_ROOT.
# Ends with 1 where no macro is in the netlist. The setup slack of the layout
# estimate stands in note FLOW-040 of the log, which tools.mk checks.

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
  out      build/synth
  threads  4
  effort   medium
  derate   1.05
  paths    20
}
set required {top filelist sdc}
set script   synth
source [file join [file dirname [info script]] synth_read.tcl]

# -----------------------------------------------------------------------------
# Constraints, with a late derate that leaves room for layout
# -----------------------------------------------------------------------------
read_sdc $opt(sdc)
set_timing_derate -late $opt(derate)

# -----------------------------------------------------------------------------
# Synthesis, netlist and reports
# -----------------------------------------------------------------------------
synthesize -effort $opt(effort)

file mkdir $opt(out)
write_netlist [file join $opt(out) $opt(top).v]
report_results                                  > [file join $opt(out) results.txt]
report_estimate -path_count 4                   > [file join $opt(out) estimate.txt]
report_checks -path_count 1000 -format end      > [file join $opt(out) endpoints.txt]
report_memories                                 > [file join $opt(out) memories.txt]
report_cell_usage -flat                         > [file join $opt(out) cells.txt]
report_check_types                              > [file join $opt(out) design_rules.txt]
report_self_check                               > [file join $opt(out) self_check.txt]

# -----------------------------------------------------------------------------
# Figures
# -----------------------------------------------------------------------------
set cells       [get_cells *]
set macro_count 0
set macro_area  0.0
set total_area  0.0
set macro_kinds {}
foreach cell $cells {
  set area [get_property $cell area]
  set total_area [expr {$total_area + $area}]
  if {[get_property $cell is_macro]} {
    incr macro_count
    set macro_area [expr {$macro_area + $area}]
    dict incr macro_kinds [get_property $cell ref_name]
  }
}
set flip_flops [expr {[llength [all_registers -cells]] - $macro_count}]

# Slack of the netlist under ideal clocks, with wires by fan-out
set netlist_slack [worst_slack -max]
set netlist_tns   [total_negative_slack -max]
report_checks -path_count 100000 -format end -slack_max 0 > [file join $opt(out) failing.txt]
set failing 0
set channel [open [file join $opt(out) failing.txt] r]
foreach line [split [read $channel] "\n"] {
  if {[string match "Endpoint *" $line]} {
    incr failing
  }
}
close $channel

# Worst path to each register word, for the designers of the units
set words {}
set channel [open [file join $opt(out) endpoints.txt] r]
foreach line [split [read $channel] "\n"] {
  if {[regexp {^Endpoint (\S+), slack (-?[0-9.]+), from (\S+)$} $line -> end value start]} {
    regsub -all {\[[0-9]+\]} $end {[]} word
    regsub {\$_.*$} $word {} word
    if {![dict exists $words $word]} {
      dict set words $word [list $end $value $start]
    }
  }
}
close $channel
file delete [file join $opt(out) paths.txt]
set channel [open [file join $opt(out) words.txt] w]
puts $channel [format "%10s  %-56s %s" "Slack" "Register word" "Start point"]
set count 0
dict for {word path} $words {
  lassign $path end value start
  puts $channel [format "%10s  %-56s %s" $value $word $start]
  if {[incr count] <= $opt(paths)} {
    report_checks -to $end >> [file join $opt(out) paths.txt]
  }
}
close $channel

set clock [lindex [get_clocks *] 0]
set rows [list \
  [list "Top"                                $opt(top)] \
  [list "Corner"                             $corner] \
  [list "Clock period (ns)"                  [get_property $clock period]] \
  [list "Late derate"                        $opt(derate)] \
  [list "Cells, macros included"             [llength $cells]] \
  [list "Flip-flops"                         $flip_flops] \
  [list "Macros"                             $macro_count]]
dict for {kind number} $macro_kinds {
  lappend rows [list "  $kind" $number]
}
lappend rows \
  [list "Macro area (um2)"                   [format %.1f $macro_area]] \
  [list "Standard cell area (um2)"           [format %.1f [expr {$total_area - $macro_area}]]] \
  [list "Total area (um2)"                   [format %.1f $total_area]] \
  [list "Setup slack, fan-out wires (ns)"    [format %.3f $netlist_slack]] \
  [list "TNS, fan-out wires (ns)"            [format %.3f $netlist_tns]] \
  [list "Failing ends, fan-out wires"        $failing]

set channel [open [file join $opt(out) summary.txt] w]
foreach row $rows {
  set text [format "%-36s %s" {*}$row]
  puts $channel $text
  puts $text
}
close $channel

if {$macro_count == 0} {
  puts stderr "synth: no SRAM macro in the netlist"
  exit 1
}
