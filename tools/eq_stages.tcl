# =============================================================================
# eq_stages.tcl
# Unit synthesis for layout, keeping its stages as hints
# =============================================================================
#
# Run as: gatesyn tools/eq_stages.tcl stages DIR key value ..
# The other keys are those of pnr_synth.tcl, which runs unchanged, so the
# netlist is the one that layout started from when the sources are the same.

if {[llength $argv] < 2 || [lindex $argv 0] ne "stages"} {
  puts stderr "eq_stages: the first key must be stages"
  exit 2
}
set stages_dir [lindex $argv 1]
set argv [lrange $argv 2 end]

# The stages are written by the synthesis step itself
rename synthesize synthesize_without_stages
proc synthesize {args} {
  synthesize_without_stages {*}$args -stages $::stages_dir
}

source [file join [file dirname [info script]] pnr_synth.tcl]
