# gatesyn script for one module at the slow corner, run by synth.mk: TOP OUTDIR SDC FILES..

lassign $argv top out sdc
set sources [lrange $argv 3 end]

proc slurp {path} {
  set channel [open $path]
  set text [read $channel]
  close $channel
  return $text
}

proc setting {name} {
  if {[info exists ::env($name)]} {
    return $::env($name)
  }
  return {}
}

# Expand .f lists; -F paths count from the list's folder, -f paths from here
set defines [setting SYNTH_DEFINES]
set includes {}
proc expand {words base} {
  set files {}
  for {set i 0} {$i < [llength $words]} {incr i} {
    set word [lindex $words $i]
    if {$word in {-f -F}} {
      incr i
      set list [file join $base [lindex $words $i]]
      set text [regsub -all -line {(//|#).*$} [slurp $list] {}]
      set from [expr {$word eq "-F" ? [file dirname $list] : "."}]
      lappend files {*}[expand $text $from]
    } elseif {[string match {*.f} $word]} {
      lappend files {*}[expand [list -f $word] $base]
    } elseif {[regexp {^\+incdir\+(.*)} $word -> dirs]} {
      foreach dir [split [string trimright $dirs +] +] {
        lappend ::includes [file join $base $dir]
      }
    } elseif {[regexp {^\+define\+(.*)} $word -> names]} {
      lappend ::defines {*}[split [string trimright $names +] +]
    } else {
      lappend files [file join $base $word]
    }
  }
  return $files
}
set files [expand $sources .]

# Libraries, macros last because the first sets the units
read_liberty {*}[setting SYNTH_LIBS] {*}[setting SYNTH_MACRO_LIBS]
set_dont_use -quiet [setting SYNTH_DONT_USE]

# Design
set options [list -top $top]
foreach define $defines {
  lappend options -define $define
}
foreach parameter [setting SYNTH_PARAMS] {
  lappend options -parameter $parameter
}
foreach dir $includes {
  lappend options -include $dir
}
read_rtl {*}$options {*}$files
set_design_rules -same_polarity
set_thread_count [expr {[setting SYNTH_THREADS] ne "" ? [setting SYNTH_THREADS] : 1}]
read_sdc $sdc

# Inner stages guide the equivalence checker; they do not change the netlist
set stages [setting SYNTH_STAGES]
if {$stages ne ""} {
  synthesize -stages $stages
} else {
  synthesize
}

# Reports
file mkdir $out
report_results > $out/results.txt
report_checks -path_count 20 > $out/setup.txt
report_checks -path_count 20 -from [all_registers -clock_pins] -to [all_registers -data_pins] > $out/setup_internal.txt

# Paths that start or end outside the registers that SYNTH_APART names (a glob,
# such as the engines of the whole design), which the 20 worst paths can hide.
# Paths from one of those registers to another are left out, also between two
# copies of a module.
set apart [setting SYNTH_APART]
if {$apart ne ""} {
  set inside_ends {}
  set outside_ends [all_outputs]
  set outside_starts [all_inputs -no_clocks]
  foreach pin [all_registers -data_pins] {
    if {[string match $apart [get_full_name $pin]]} {
      lappend inside_ends $pin
    } else {
      lappend outside_ends $pin
    }
  }
  foreach pin [all_registers -clock_pins] {
    if {![string match $apart [get_full_name $pin]]} {
      lappend outside_starts $pin
    }
  }
  foreach cell [get_cells -quiet -filter "is_macro == true"] {
    foreach pin [get_pins -of_objects $cell -filter "direction == input"] {
      if {[get_property $pin is_register_clock]} {
        lappend outside_starts $pin
      } else {
        lappend outside_ends $pin
      }
    }
  }
  set channel [open $out/setup_apart.txt w]
  puts $channel "Paths that end outside $apart"
  close $channel
  report_checks -path_count 20 -to $outside_ends >> $out/setup_apart.txt
  set channel [open $out/setup_apart.txt a]
  puts $channel "\nPaths that start outside $apart and end inside"
  close $channel
  if {[llength $inside_ends]} {
    report_checks -path_count 20 -from $outside_starts -to $inside_ends >> $out/setup_apart.txt
  }
}
report_cell_usage > $out/cells.txt
report_memories > $out/memories.txt
write_netlist $out/$top.v

# Macro instances, and their count by kind
set macros [dict create]
set channel [open $out/macros.txt w]
foreach cell [get_cells -filter "is_macro == true"] {
  set kind [get_property $cell ref_name]
  dict incr macros $kind
  puts $channel "$kind [get_full_name $cell]"
}
close $channel

# Summary: cells and the worst setup path
set start none
set end none
regexp -line {^Startpoint ([^,\s]+)} [slurp $out/setup.txt] -> start
regexp -line {^Endpoint ([^,\s]+)} [slurp $out/setup.txt] -> end
set internal_start none
set internal_end none
set internal_slack none
regexp -line {^Startpoint ([^,\s]+)} [slurp $out/setup_internal.txt] -> internal_start
regexp -line {^Endpoint ([^,\s]+), slack (\S+)} [slurp $out/setup_internal.txt] -> internal_end internal_slack
set results [slurp $out/results.txt]
regexp -line {^cells (\d+)} $results -> cells
regexp -line {^registers (\d+)} $results -> registers
regexp -line {^area (\S+)} $results -> area

set channel [open $out/summary.txt w]
puts $channel "module          $top"
puts $channel "parameters      [expr {[setting SYNTH_PARAMS] ne {} ? [setting SYNTH_PARAMS] : {as written}}]"
puts $channel "cells           $cells (registers $registers)"
puts $channel "area            $area um2"
set slack [worst_slack -max]
if {$slack >= 1e29} {
  puts $channel "setup slack     none, no path is timed"
} else {
  puts $channel "setup slack     [format %.1f $slack] ps at the slow corner, ideal clock"
}
puts $channel "setup TNS       [format %.1f [total_negative_slack -max]] ps"
puts $channel "worst path      $start -> $end"
if {[string is double -strict $internal_slack]} {
  set internal_slack [format %.1f $internal_slack]
}
puts $channel "reg to reg      $internal_slack ps, $internal_start -> $internal_end"
if {$apart ne ""} {
  set worst none
  set worst_start none
  set worst_end none
  set text [slurp $out/setup_apart.txt]
  foreach {match end slack start} [regexp -all -inline -line \
      {^Endpoint ([^,\s]+), slack (\S+)\nStartpoint ([^,\s]+)} $text] {
    if {$worst eq "none" || $slack < $worst} {
      set worst $slack
      set worst_start $start
      set worst_end $end
    }
  }
  if {[string is double -strict $worst]} {
    set worst [format %.1f $worst]
  }
  puts $channel "outside $apart $worst ps, $worst_start -> $worst_end"
}
set kinds {}
dict for {name count} $macros {
  lappend kinds "$count x $name"
}
puts $channel "macros          [expr {[llength $kinds] ? [join $kinds {, }] : {none}}]"
close $channel
