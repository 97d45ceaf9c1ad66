set top $::env(SYNTH_TOP)
set out $::env(SYNTH_OUT)

# libraries, macros last because the first sets the units
foreach lib $::env(SYNTH_LIBS) {
  read_liberty $lib
}
foreach lef $::env(SYNTH_LEFS) {
  read_lef $lef
}
set_dont_use $::env(SYNTH_DONT_USE)

# sources from the flattened file list
set options {}
set files {}
foreach word $::env(SYNTH_SOURCES) {
  if {[string match +incdir+* $word]} {
    foreach dir [lrange [split $word +] 2 end] {
      if {$dir ne ""} {
        lappend options -include $dir
      }
    }
  } elseif {[string match +define+* $word]} {
    foreach define [lrange [split $word +] 2 end] {
      if {$define ne ""} {
        lappend options -define $define
      }
    }
  } elseif {[string match {[-+]*} $word]} {
    error "file list option $word is not taken by the synthesis script"
  } else {
    lappend files $word
  }
}
# modules that keep their place and ports in the netlist
if {[info exists ::env(SYNTH_KEEP)] && $::env(SYNTH_KEEP) ne ""} {
  set_keep_hierarchy -in_place {*}$::env(SYNTH_KEEP)
}
read_rtl -top $top {*}$options {*}$files

set_reset_inputs rst_ni
set_design_rules -same_polarity -no_loops
set_thread_count $::env(SYNTH_THREADS)

read_sdc $::env(SYNTH_SDC)

# units whose crossing paths are reported, kept in place by SYNTH_KEEP
set boundaries [expr {[info exists ::env(SYNTH_BOUNDARIES)] && $::env(SYNTH_BOUNDARIES) ne ""}]
if {$boundaries} {
  source [file join [file dirname [info script]] boundaries.tcl]
  set units [boundary_units $::env(SYNTH_BOUNDARIES)]
  set boundary_instances {}
  set boundary_modules [dict create]
  foreach unit $units {
    lassign $unit instance module
    lappend boundary_instances $instance
    dict set boundary_modules $instance $module
  }
  # cells outside the units that count as part of one, as pairs of module
  # and pattern
  set boundary_beside {}
  if {[info exists ::env(SYNTH_BOUNDARY_BESIDE)]} {
    foreach {module pattern} $::env(SYNTH_BOUNDARY_BESIDE) {
      set index [lsearch -index 1 $units $module]
      if {$index < 0} {
        error "SYNTH_BOUNDARY_BESIDE names $module, which is not a unit"
      }
      lappend boundary_beside [lindex $units $index 0] $pattern
    }
  }
}

# inner stages for the equivalence checker, when asked for
if {[info exists ::env(SYNTH_STAGES)] && $::env(SYNTH_STAGES) ne ""} {
  synthesize -stages $::env(SYNTH_STAGES)
} else {
  synthesize
}

write_netlist $out/$top.v
report_results > $out/results.txt
report_cell_usage > $out/area.txt
report_memories > $out/memories.txt
report_check_types -violators > $out/limits.txt
report_estimate > $out/estimate.txt
report_checks -path_count 20 > $out/timing.txt

# worst path into each unit
set units {}
foreach cell [get_cells *] {
  set name [get_full_name $cell]
  set dot [string first . $name]
  if {$dot > 0} {
    dict set units [string range $name 0 [expr {$dot - 1}]] 1
  }
}
set units [lsort [dict keys $units]]
foreach unit $units {
  report_checks -to [get_cells $unit.*] >> $out/units.txt
}

if {$boundaries} {
  report_boundaries $out
}

puts "worst path into each unit"
foreach unit $units {
  report_checks -to [get_cells $unit.*] -format end
}
puts "worst path to the outputs"
report_checks -to [all_outputs] -format end
report_results
