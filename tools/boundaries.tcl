# The units must be kept in place, because only then do the nets at their
# ports keep the port names after synthesis.

# kept instances and their modules, before synthesis
proc boundary_units {modules} {
  set units {}
  foreach cell [get_cells -hierarchical -filter {is_hierarchical == 1} *] {
    set module [get_property $cell ref_name]
    foreach wanted $modules {
      if {$module eq $wanted || [regexp "^[string map {. \\.} $wanted]\[^a-zA-Z0-9_\]" $module]} {
        lappend units [list [get_full_name $cell] $wanted]
      }
    }
  }
  foreach wanted $modules {
    if {[lsearch -index 1 $units $wanted] < 0} {
      error "kept unit $wanted has no instance in the design"
    }
  }
  return $units
}

# Instance names hold brackets, so they are compared as plain text.
proc boundary_inside {instance name} {
  return [expr {[string first "$instance/" $name] == 0}]
}

# unit of a pin or port name: the longest kept instance in front of it, then
# the patterns of registers that belong to a unit
proc boundary_unit_of {name} {
  set best ""
  foreach instance $::boundary_instances {
    if {[boundary_inside $instance $name] &&
        [string length $instance] > [string length $best]} {
      set best $instance
    }
  }
  if {$best ne ""} {
    return $best
  }
  foreach {instance pattern} $::boundary_beside {
    if {[string match $pattern $name]} {
      return $instance
    }
  }
  if {[string first / $name] < 0} {
    return "port"
  }
  return "glue"
}

# bits of the ports of one instance, grouped by port
proc boundary_ports {instance suffix} {
  set ports [dict create]
  set nets [get_nets -quiet [list "$instance/*_$suffix" "$instance/*_$suffix\[*\]"]]
  foreach net $nets {
    set name [get_full_name $net]
    set port [string range $name [expr {[string length $instance] + 1}] end]
    regsub {(\[[0-9]+\])+$} $port "" port
    if {$port in {clk_i rst_ni}} {
      continue
    }
    dict lappend ports $port $net
  }
  return $ports
}

# load pins of port bits, outside the instance for outputs and inside for inputs
proc boundary_pin_map {instance suffix} {
  set map [dict create]
  dict for {port nets} [boundary_ports $instance $suffix] {
    foreach net $nets {
      set name [get_full_name $net]
      foreach pin [get_pins -quiet -of_objects $net] {
        set pin_name [get_full_name $pin]
        if {[get_property $pin direction] ne "input"} {
          continue
        }
        if {[boundary_inside $instance $pin_name] == ($suffix eq "i")} {
          dict set map $pin_name $name
        }
      }
    }
  }
  return $map
}

proc boundary_cached_map {instance suffix} {
  if {![info exists ::boundary_maps($instance,$suffix)]} {
    set ::boundary_maps($instance,$suffix) [boundary_pin_map $instance $suffix]
  }
  return $::boundary_maps($instance,$suffix)
}

# a port bit that the maps lack is shown by the name that its net has
proc boundary_net_of {pin} {
  set nets [get_nets -quiet -of_objects [get_pins -quiet [list $pin]]]
  if {[llength $nets] == 0} {
    return ""
  }
  return "([get_full_name [lindex $nets 0]])"
}

proc boundary_read {file} {
  set channel [open $file r]
  set text [read $channel]
  close $channel
  return [split $text \n]
}

# endpoints of the paths through the given bits, one line each
proc boundary_endpoints {pins tmp} {
  report_checks -through $pins -format end -path_count 10000000 > $tmp
  set ends {}
  foreach line [boundary_read $tmp] {
    if {[string trim $line] eq "" || [string trim $line] eq "no path is found"} {
      continue
    }
    if {![regexp {^Endpoint (\S+), slack (\S+), from (\S+)$} $line -> end slack start]} {
      error "unread line of report_checks: $line"
    }
    if {![string is double -strict $slack]} {
      error "endpoint $end has no slack: $line"
    }
    lappend ends [list $end $slack $start]
  }
  return $ends
}

# the units and ports that the worst path passes
proc boundary_route {pins end tmp} {
  report_checks -through $pins -to [list $end] -path_count 1 > $tmp
  set hops {}
  foreach line [boundary_read $tmp] {
    if {[regexp {(\S+) -> (\S+) \((\S+)\) (\S+)\s*$} $line -> input output cell net]} {
      set slash [string last / $input]
      set instance [string range $input 0 [expr {$slash - 1}]]
      lappend hops [list $instance $input]
    }
  }
  if {[llength $hops] == 0} {
    error "no path to $end in the full report"
  }
  lappend hops [list [string range $end 0 [expr {[string last / $end] - 1}]] $end]
  set units {}
  set ports {}
  set previous ""
  set previous_input ""
  foreach hop $hops {
    lassign $hop instance input
    set unit [boundary_unit_of "$instance/x"]
    if {$previous ne "" && $unit ne $previous} {
      if {$previous in $::boundary_instances && [boundary_inside $previous $previous_input]} {
        set map [boundary_cached_map $previous o]
        if {[dict exists $map $input]} {
          lappend ports [dict get $map $input]
        } else {
          lappend ports "$previous/?[boundary_net_of $input]"
        }
      }
      if {$unit in $::boundary_instances && [boundary_inside $unit $input]} {
        set map [boundary_cached_map $unit i]
        if {[dict exists $map $input]} {
          lappend ports [dict get $map $input]
        } else {
          lappend ports "$unit/?[boundary_net_of $input]"
        }
      }
    }
    if {$unit ne $previous} {
      lappend units $unit
    }
    set previous $unit
    set previous_input $input
  }
  if {[llength $ports] == 0} {
    error "the path to $end crosses no port"
  }
  return [list [join $units ">"] [join $ports ">"]]
}

proc report_boundaries {out} {
  set tmp $out/boundary_query.txt
  set raw [open $out/boundary_paths.txt w]
  set buses 0
  set crossing 0
  foreach instance $::boundary_instances {
    set outputs [boundary_ports $instance o]
    set inputs [boundary_ports $instance i]
    puts $raw "unit $instance [dict get $::boundary_modules $instance] outputs [dict size $outputs] inputs [dict size $inputs]"
    if {[dict size $outputs] == 0 || [dict size $inputs] == 0} {
      error "kept unit $instance shows no port nets after synthesis"
    }
    set exits [dict create]
    dict for {pin bit} [boundary_cached_map $instance o] {
      regsub {(\[[0-9]+\])+$} [string range $bit [expr {[string length $instance] + 1}] end] "" port
      dict lappend exits $port $pin
    }
    dict for {port nets} $outputs {
      if {![dict exists $exits $port]} {
        puts $raw "outside $instance $port"
        continue
      }
      set pins [get_pins [dict get $exits $port]]
      set start [clock milliseconds]
      set ends [boundary_endpoints $pins $tmp]
      incr buses
      set worst [dict create]
      set count 0
      foreach item $ends {
        lassign $item end slack from
        set unit [boundary_unit_of $end]
        if {$unit eq $instance || $unit eq "port"} {
          continue
        }
        puts $raw "path $instance $port $unit $slack $end $from"
        incr count
        if {![dict exists $worst $unit] || $slack < [lindex [dict get $worst $unit] 0]} {
          dict set worst $unit [list $slack $end $from]
        }
      }
      dict for {unit item} $worst {
        lassign $item slack end from
        lassign [boundary_route $pins $end $tmp] units ports
        puts $raw "worst $instance $port $unit $slack $end $from $units $ports"
      }
      incr crossing $count
      puts "boundary: $instance $port, [llength $ends] endpoints, $count in other units,\
        [expr {[clock milliseconds] - $start}] ms"
    }
  }
  puts $raw "end buses $buses paths $crossing"
  close $raw
  file delete $tmp
  if {$buses == 0} {
    error "no output port of a kept unit was timed"
  }
}
