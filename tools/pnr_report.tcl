# Figures of one routed unit at one corner, from the flow's final database
# and parasitics. With PNR_LAYOUT_CHECKS set the routing is checked too.
set results $::env(PNR_RESULTS)
set corner $::env(PNR_CORNER)

foreach lib $::env(PNR_LIBS) {
  read_liberty $lib
}
read_db $results/6_final.odb
read_sdc $::env(PNR_SDC)

# clock margins as the timer holds them
# A line of the SDC that fails on a name only warns, so the margins are read
# back from the timer's own copy and a dropped one leaves its figure missing.
set channel [file tempfile sdc_copy]
close $channel
write_sdc $sdc_copy
set channel [open $sdc_copy]
set margins {}
while {[gets $channel line] >= 0} {
  if {[regexp {^set_clock_uncertainty (-setup |-hold )?([-0-9.]+) } $line -> kind value]} {
    if {$kind ne "-hold "} {
      dict set margins uncertainty_setup $value
    }
    if {$kind ne "-setup "} {
      dict set margins uncertainty_hold $value
    }
  } elseif {[regexp {^set_clock_transition ([-0-9.]+) } $line -> value]} {
    dict set margins clock_transition $value
  }
}
close $channel
file delete $sdc_copy

set_propagated_clock [all_clocks]
read_spef $results/6_final.spef

proc figure {name value} {
  puts "figure $name $value"
}

if {[info exists ::env(PNR_LAYOUT_CHECKS)]} {
  set block [ord::get_db_block]

  # cells of the netlist, without fill, decap, tap and antenna cells
  set cells 0
  foreach inst [$block getInsts] {
    set type [[$inst getMaster] getType]
    if {$type ni {CORE_SPACER CORE_WELLTAP CORE_ANTENNACELL} && ![string match ENDCAP* $type]} {
      incr cells
    }
  }
  figure cells $cells

  # signal nets with two pins or more, and those without wires
  set nets 0
  set unrouted 0
  foreach net [$block getNets] {
    if {[$net getSigType] in {POWER GROUND}} {
      continue
    }
    set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
    if {$pins < 2} {
      continue
    }
    incr nets
    if {[$net getWire] eq "NULL"} {
      incr unrouted
    }
  }
  figure nets $nets
  figure unrouted $unrouted
  figure wiring_faults [check_wiring]

  # violations are counted from the markers that the check leaves
  drt::check_drc -output_file $::env(PNR_DRC_REPORT)
  set markers [$block findMarkerCategory DRC]
  if {$markers eq "NULL"} {
    error "check_drc left no markers"
  }
  figure drc [$markers getMarkerCount]
}

dict for {name value} $margins {
  figure "$name $corner" [format %.1f $value]
}

# slack in ps
figure "setup_wns $corner" [sta::format_time [sta::worst_slack_cmd max] 1]
figure "setup_tns $corner" [sta::format_time [sta::total_negative_slack_cmd max] 1]
figure "hold_wns $corner" [sta::format_time [sta::worst_slack_cmd min] 1]
figure "hold_tns $corner" [sta::format_time [sta::total_negative_slack_cmd min] 1]
report_checks -path_delay max -format end
report_checks -path_delay min -format end
report_checks -path_delay max -format full_clock_expanded
report_checks -path_delay min -format full_clock_expanded
