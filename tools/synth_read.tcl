# =============================================================================
# synth_read.tcl
# Arguments, libraries and sources of a synthesis run
# =============================================================================
#
# Sourced by synth.tcl and pnr_synth.tcl after they set opt (keys with their
# defaults), required (keys that must be given) and script (the name in
# messages).

# -----------------------------------------------------------------------------
# Arguments
# -----------------------------------------------------------------------------
if {[llength $argv] % 2 != 0} {
  puts stderr "$script: arguments come in key and value pairs"
  exit 2
}
foreach {key value} $argv {
  if {![info exists opt($key)]} {
    puts stderr "$script: unknown key $key"
    exit 2
  }
  set opt($key) $value
}
foreach key $required {
  if {$opt($key) eq {}} {
    puts stderr "$script: no $key given"
    exit 2
  }
}
if {![info exists env(PDK_ROOT)] || $env(PDK_ROOT) eq {}} {
  puts stderr "$script: PDK_ROOT is not set"
  exit 2
}

# -----------------------------------------------------------------------------
# Slow corner: standard cells first, since the first library sets the units
# -----------------------------------------------------------------------------
set pdk        [file join $env(PDK_ROOT) ihp-sg13g2 libs.ref]
set corner     slow_1p08V_125C
set cell_lib   [file join $pdk sg13g2_stdcell lib sg13g2_stdcell_$corner.lib]
set macros     {RM_IHPSG13_1P_1024x64_c2_bm_bist
                RM_IHPSG13_1P_512x64_c2_bm_bist
                RM_IHPSG13_1P_256x64_c2_bm_bist}
set macro_libs {}
set macro_lefs {}
foreach macro $macros {
  lappend macro_libs [file join $pdk sg13g2_sram lib ${macro}_$corner.lib]
  lappend macro_lefs [file join $pdk sg13g2_sram lef $macro.lef]
}
set lefs [concat [list [file join $pdk sg13g2_stdcell lef sg13g2_tech.lef] \
                       [file join $pdk sg13g2_stdcell lef sg13g2_stdcell.lef]] $macro_lefs]

foreach path [concat [list $cell_lib] $macro_libs $lefs] {
  if {![file readable $path]} {
    puts stderr "$script: cannot read $path"
    exit 2
  }
}

read_liberty $cell_lib
foreach path $macro_libs {
  read_liberty $path
}
read_lef $lefs

# -----------------------------------------------------------------------------
# Sources from the nested file lists
# -----------------------------------------------------------------------------
proc read_file_list {path} {
  set files {}
  set channel [open $path r]
  set text [read $channel]
  close $channel
  regsub -all {//[^\n]*} $text {} text
  regsub -all {#[^\n]*} $text {} text
  set words [regexp -all -inline {\S+} $text]
  for {set index 0} {$index < [llength $words]} {incr index} {
    set word [lindex $words $index]
    if {$word eq "-f" || $word eq "-F"} {
      incr index
      set files [concat $files [read_file_list [lindex $words $index]]]
    } elseif {[string index $word 0] in {- +}} {
      puts stderr "$::script: option $word in $path is not handled"
      exit 2
    } else {
      lappend files $word
    }
  }
  return $files
}

set sources [concat [read_file_list $opt(filelist)] $opt(extra)]
foreach path $sources {
  if {![file readable $path]} {
    puts stderr "$script: cannot read source $path"
    exit 2
  }
}

set rtl_options [list -top $opt(top) -no_guesses]
foreach name $opt(define) {
  lappend rtl_options -define $name
}

set_thread_count $opt(threads)
set_design_rules -same_polarity -no_loops
if {$opt(reset) ne {}} {
  set_reset_inputs $opt(reset)
}
read_rtl {*}$rtl_options $sources
