# ============================================================================
# synth.tcl : gatesyn synthesis of the decoder with reports
# ============================================================================
# Run as `gatesyn synth.tcl` from the top Makefile, which exports the
# settings below.

# ----------------------------------------------------------------------------
# Settings
# ----------------------------------------------------------------------------
proc setting {name {required 1}} {
  if {[info exists ::env($name)] && [string trim $::env($name)] ne ""} {
    return [string trim $::env($name)]
  }
  if {$required} {
    puts stderr "synth.tcl: $name is not set"
    exit 3
  }
  return ""
}

set top        [setting SYN_TOP]            ;# top module
set file_list  [setting SYN_FILELIST]       ;# sources, +incdir+DIR, -I DIR
set parameters [setting SYN_PARAMS 0]       ;# NAME=VALUE of the top
set libs       [setting SYN_LIBS]           ;# cell libraries, the first sets units
set macro_libs [setting SYN_MACRO_LIBS 0]   ;# macro libraries, read last
set macros     [setting SYN_MACROS 0]       ;# macro cell names
set dont_use   [setting SYN_DONT_USE 0]     ;# barred cell patterns
set sdc        [setting SYN_SDC]
set out        [setting SYN_OUT]            ;# output folder
set threads    [setting SYN_THREADS 0]
if {$threads eq ""} {
  set threads 1
}
file mkdir $out

# ----------------------------------------------------------------------------
# File list
# ----------------------------------------------------------------------------
# Every word must be a source or an include folder. Anything else stops
# the run, so that a file list the other tools read differently is seen.
proc read_file_list {path} {
  set sources  {}
  set includes {}
  set handle [open $path r]
  set words {}
  while {[gets $handle line] >= 0} {
    regsub {//.*$} $line {} line
    regsub {^\s*#.*$} $line {} line
    foreach word [regexp -all -inline {\S+} $line] {
      lappend words $word
    }
  }
  close $handle

  for {set index 0} {$index < [llength $words]} {incr index} {
    set word [lindex $words $index]
    if {[string match +incdir+* $word]} {
      foreach dir [split [string range $word 8 end] +] {
        if {$dir ne ""} {
          lappend includes $dir
        }
      }
    } elseif {$word eq "-I"} {
      incr index
      lappend includes [lindex $words $index]
    } elseif {[string match -I* $word]} {
      lappend includes [string range $word 2 end]
    } elseif {[regexp {\.(v|sv|vh|svh)$} $word] && ![string match -* $word]} {
      if {![file exists $word]} {
        puts stderr "synth.tcl: $path names $word, which does not exist"
        exit 3
      }
      if {![regexp {\.(vh|svh)$} $word]} {
        lappend sources $word
      }
    } else {
      puts stderr "synth.tcl: $path: cannot read the word '$word'"
      exit 3
    }
  }
  if {[llength $sources] == 0} {
    puts stderr "synth.tcl: $path names no source"
    exit 3
  }
  return [list $sources $includes]
}

lassign [read_file_list $file_list] sources includes

# ----------------------------------------------------------------------------
# Libraries
# ----------------------------------------------------------------------------
foreach lib $libs {
  read_liberty $lib
}
foreach lib $macro_libs {
  read_liberty $lib
}
if {$dont_use ne ""} {
  set_dont_use $dont_use
}

# ----------------------------------------------------------------------------
# Design
# ----------------------------------------------------------------------------
set read_options [list -top $top]
foreach dir $includes {
  lappend read_options -include $dir
}
foreach parameter $parameters {
  lappend read_options -parameter $parameter
}
read_rtl {*}$read_options $sources

set_thread_count $threads
set_reset_inputs rst_n
set_design_rules -same_polarity

read_sdc $sdc

# ----------------------------------------------------------------------------
# Build
# ----------------------------------------------------------------------------
synthesize

write_netlist $out/$top.v
write_reference -json $out/reference.json $out/reference.v

# ----------------------------------------------------------------------------
# Reports
# ----------------------------------------------------------------------------
report_results          > $out/results.rpt
report_estimate         > $out/estimate.rpt
report_cell_usage       > $out/cells.rpt
report_design_area      > $out/area.rpt
report_checks -path_count 10 > $out/worst_paths.rpt
report_self_check       > $out/self_check.rpt
report_check_types      > $out/design_rules.rpt

# Registers and macros by unit. A unit is the first instance below the
# top whose name begins with u_, so engine slices stay apart.
proc unit_of {name} {
  set parts [split $name .]
  if {[llength $parts] < 2} {
    return top
  }
  set path {}
  foreach part [lrange $parts 0 end-1] {
    lappend path $part
    if {[string match u_* $part]} {
      return [join $path .]
    }
  }
  return [lindex $parts 0]
}

set unit_cells [dict create]
set macro_count [dict create]
foreach cell [all_registers] {
  set name [get_full_name $cell]
  dict lappend unit_cells [unit_of $name] $cell
  set ref [get_property $cell ref_name]
  if {[lsearch -exact $macros $ref] >= 0} {
    dict incr macro_count $ref
  }
}

file delete -force $out/units.rpt $out/unit_paths.rpt
foreach unit [lsort [dict keys $unit_cells]] {
  set cells [dict get $unit_cells $unit]
  set units_file [open $out/units.rpt a]
  puts $units_file "unit $unit registers [llength $cells]"
  close $units_file
  report_checks -to $cells -format end >> $out/units.rpt
  report_checks -to $cells >> $out/unit_paths.rpt
}
report_checks -to [all_outputs] -format end > $out/outputs.rpt

# ----------------------------------------------------------------------------
# Summary
# ----------------------------------------------------------------------------
set summary [open $out/summary.txt w]
puts $summary "top $top"
puts $summary "parameters $parameters"
puts $summary "period [get_property [get_clocks clk] period]"
puts $summary "wns [worst_slack -max]"
puts $summary "tns [total_negative_slack -max]"
puts $summary "self_check [report_self_check]"
foreach macro $macros {
  set count 0
  if {[dict exists $macro_count $macro]} {
    set count [dict get $macro_count $macro]
  }
  puts $summary "macro $macro $count"
}
close $summary
