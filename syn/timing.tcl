# ACG_REPAIRED=1 under openroad: repair slew and capacitance, then the worst setup path by sizing,
# pin swaps and cloning. with no placement there is no wire load, which makes the figure
# optimistic, and no buffer tree, which makes it pessimistic on nets to many ram macros.
set repaired [expr { [info exists ::env(ACG_REPAIRED)] && $::env(ACG_REPAIRED) == 1 }]
if { $repaired } {
  foreach lef $::env(ACG_LEFS) {
    read_lef $lef
  }
}
foreach lib $::env(ACG_LIBS) {
  read_liberty $lib
}
# a linked design is one netlist per unit and one for the glue above them
foreach netlist $::env(ACG_NETLIST) {
  read_verilog $netlist
}
link_design $::env(ACG_TOP)
read_sdc $::env(ACG_SDC)
if { $repaired } {
  source $::env(ACG_RC)
  repair_design
  repair_timing -setup -repair_tns 0 -skip_last_gasp
}

# one pass over the hierarchy: a row for every hierarchical instance down to ACG_DEPTH, each
# unit instance found on the way (ACG_UNITS) and the area of every library cell
set depth_limit [expr { [info exists ::env(ACG_DEPTH)] ? $::env(ACG_DEPTH) : 2 }]
set unit_names [expr { [info exists ::env(ACG_UNITS)] ? $::env(ACG_UNITS) : {} }]
set rows {}
set units {}
set cell_area [dict create]

proc leaf_stats { parent depth } {
  global rows units unit_names depth_limit cell_area
  set count 0
  set area 0.0
  foreach cell [get_cells -quiet $parent*] {
    if { ![get_property $cell is_hierarchical] } {
      set ref [get_property $cell ref_name]
      if { ![dict exists $cell_area $ref] } {
        # a module left unlinked has no area; the caller fails on it
        if { [catch { get_property [get_lib_cells -of_objects $cell] area } area_of_ref] } {
          set area_of_ref 0
        }
        dict set cell_area $ref $area_of_ref
      }
      incr count
      set area [expr { $area + [dict get $cell_area $ref] }]
      continue
    }
    set name [get_full_name $cell]
    set module [lindex [split [get_property $cell ref_name] "\$"] 0]
    if { $module in $unit_names } {
      lappend units $name
    }
    set row [llength $rows]
    lappend rows {}
    lassign [leaf_stats "$name/" [expr { $depth + 1 }]] sub_count sub_area
    if { $depth <= $depth_limit } {
      lset rows $row [list "[string repeat {  } [expr { $depth - 1 }]]$name" $module $sub_count \
        $sub_area]
    }
    incr count $sub_count
    set area [expr { $area + $sub_area }]
  }
  return [list $count $area]
}

lassign [leaf_stats "" 1] total_count total_area
puts "== cells"
puts $total_count
puts "== area"
puts [format "%.1f um2" $total_area]
puts "== cells per instance"
puts [format "%-56s %-22s %9s %12s" instance module cells "area um2"]
foreach row $rows {
  if { $row != {} } {
    puts [format "%-56s %-22s %9d %12.1f" {*}$row]
  }
}

puts "== worst setup slack"
report_worst_slack -max -digits 1
report_tns -digits 1
set failing [find_timing_paths -path_delay max -slack_max 0 -group_path_count 100000 \
  -endpoint_path_count 1]
puts "failing endpoints [llength $failing]"
set reg_paths [find_timing_paths -path_delay max -group_path_count 1 \
  -from [all_registers -clock_pins] -to [all_registers -data_pins]]
if { [llength $reg_paths] > 0 } {
  puts [format "reg2reg slack %.1f" [get_property [lindex $reg_paths 0] slack]]
} else {
  puts "reg2reg slack none"
}

# one line per start and end register, bus bits folded
proc bus_name { name } {
  regsub -all {\[[0-9]+\]} $name {[*]} name
  regsub {\$_[A-Z0-9_]+_(/[A-Z]+)?$} $name {} name
  return $name
}

# cell outputs between start and end
proc path_levels { path } {
  set points [get_property $path points]
  set levels 0
  foreach point [lrange $points 1 end-1] {
    if { [get_property [get_property $point pin] direction] == "output" } {
      incr levels
    }
  }
  return $levels
}

puts "== worst paths"
puts [format "%9s %6s  %-60s %s" slack levels startpoint endpoint]
set seen [dict create]
set group_paths {}
foreach path [find_timing_paths -path_delay max -group_path_count 10000 -endpoint_path_count 1 \
    -unique_paths_to_endpoint] {
  set start [bus_name [get_full_name [get_property $path startpoint]]]
  set end [bus_name [get_full_name [get_property $path endpoint]]]
  if { [dict exists $seen "$start $end"] } {
    continue
  }
  dict set seen "$start $end" 1
  lappend group_paths $path
  puts [format "%9.1f %6d  %-60s %s" [get_property $path slack] [path_levels $path] $start $end]
  if { [dict size $seen] >= 25 } {
    break
  }
}

# the worst path of each failing group, with its nets and the source lines of named cells
puts "== failing group detail"
sta::set_report_path_fields 0 0 1 0 0 1 0 1
set shown 0
foreach path $group_paths {
  if { [get_property $path slack] >= 0 || $shown >= 12 } {
    break
  }
  sta::report_path_ends [list $path]
  incr shown
}
puts "failing groups shown $shown"

puts "== worst path detail"
report_checks -path_delay max -group_path_count 3 -fields {fanout} -digits 1

puts "== worst reg2reg path detail"
report_checks -path_delay max -from [all_registers -clock_pins] -to [all_registers -data_pins] \
  -fields {fanout} -digits 1

proc path_row { label path } {
  if { $path == {} } {
    return [format "%-30s %9s" $label none]
  }
  return [format "%-30s %9.1f %6d  %s -> %s" $label [get_property $path slack] [path_levels $path] \
    [bus_name [get_full_name [get_property $path startpoint]]] \
    [bus_name [get_full_name [get_property $path endpoint]]]]
}

# paths that start and end in the same unit, and paths that leave a unit through its ports.
# a path object lives only until the next search, so the worst one is searched again.
proc leaving_path { unit } {
  global units unit_registers
  set registers [dict get $unit_registers $unit]
  if { $unit == "glue" } {
    set ports [get_pins [lmap other $units { list $other/* }]]
  } else {
    set ports [get_pins $unit/*]
  }
  return [lindex [find_timing_paths -path_delay max -from $registers -through $ports] 0]
}

if { $units != {} } {
  # registers and macros of each unit, and of the glue around them
  set unit_registers [dict create]
  foreach unit [concat $units glue] {
    dict set unit_registers $unit {}
  }
  foreach register [all_registers -cells] {
    set name [get_full_name $register]
    set owner glue
    foreach unit $units {
      if { [string first "$unit/" $name] == 0 } {
        set owner $unit
        break
      }
    }
    dict lappend unit_registers $owner $register
  }

  puts "== worst path inside each unit"
  puts [format "%-30s %9s %6s  %s" unit slack levels "startpoint -> endpoint"]
  foreach unit $units {
    set registers [dict get $unit_registers $unit]
    puts [path_row $unit [lindex [find_timing_paths -path_delay max -from $registers \
      -to $registers] 0]]
  }

  puts "== worst path between units"
  puts [format "%-30s %9s %6s  %s" "from unit" slack levels "startpoint -> endpoint"]
  set worst {}
  foreach unit [concat $units glue] {
    set path [leaving_path $unit]
    puts [path_row $unit $path]
    if { $path != {} && ($worst == {} || [get_property $path slack] < [lindex $worst 0]) } {
      set worst [list [get_property $path slack] $unit]
    }
  }
  if { $worst != {} } {
    set path [leaving_path [lindex $worst 1]]
    puts [path_row worst $path]
    puts "== worst path between units detail"
    sta::set_report_path_fields 0 0 1 0 0 1 0 1
    sta::report_path_ends [list $path]
  }
}

# A signal that leaves a unit for another unit must leave a register or keep port_margin of
# setup slack. The worst path to each register outside the unit is searched through the unit's
# outputs, once from anywhere and once from the unit's own registers, which the first search can
# hide. A start counts as a register when at most one cell lies between it and the port.
set port_margin 200

# the leaf pin that drives each output pin of a unit, found through the ports of sub-modules
proc port_drivers { unit } {
  set drivers [dict create]
  foreach port [get_pins -quiet $unit/* -filter "direction == output"] {
    set driver $port
    while { $driver != {} && [get_property $driver is_hierarchical] } {
      set driver [lindex [get_pins -quiet -of_objects [get_nets -quiet [get_full_name $driver]] \
        -filter "direction == output"] 0]
    }
    if { $driver != {} } {
      dict set drivers [get_full_name $driver] [get_full_name $port]
    }
  }
  return $drivers
}

# the port a path leaves its unit through, and the cells after the start up to that port
proc port_crossing { path unit drivers } {
  set points [get_property $path points]
  set levels [expr { [get_property [get_property [lindex $points 0] pin] direction] == "output" ?
    -1 : 0 }]
  set last {}
  foreach point $points {
    set pin [get_property $point pin]
    if { [string first "$unit/" [get_full_name $pin]] == 0 } {
      set last $pin
    } elseif { $last != {} } {
      break
    }
    if { [get_property $pin direction] == "output" } {
      incr levels
    }
  }
  if { $last == {} } {
    return [list none $levels]
  }
  if { [dict exists $drivers [get_full_name $last]] } {
    return [list [dict get $drivers [get_full_name $last]] $levels]
  }
  return [list [get_full_name [get_nets -of_objects $last]] $levels]
}

if { $units != {} } {
  puts "== unit outputs below $port_margin ps"
  puts [format "%9s %6s  %-8s  %-44s %-50s %s" slack levels start port startpoint endpoint]
  set rows [dict create]
  foreach unit $units {
    set drivers [port_drivers $unit]
    set others {}
    dict for {owner registers} $unit_registers {
      if { $owner != $unit } {
        lappend others {*}$registers
      }
    }
    set outputs [get_pins $unit/* -filter "direction == output"]
    foreach from [list {} [list -from [dict get $unit_registers $unit]]] {
      foreach path [find_timing_paths -path_delay max {*}$from -through $outputs -to $others \
          -slack_max $port_margin -group_path_count 1000000 -endpoint_path_count 1 \
          -unique_paths_to_endpoint] {
        lassign [port_crossing $path $unit $drivers] port levels
        set start [get_full_name [get_property $path startpoint]]
        set kind through
        if { [string first "$unit/" $start] == 0 } {
          set kind [expr { $levels <= 1 ? "register" : "logic" }]
        }
        set key "[bus_name $port] $kind"
        set slack [get_property $path slack]
        if { ![dict exists $rows $key] || $slack < [lindex [dict get $rows $key] 0] } {
          dict set rows $key [list $slack $levels $kind [bus_name $port] [bus_name $start] \
            [bus_name [get_full_name [get_property $path endpoint]]]]
        }
      }
    }
  }
  set unregistered 0
  foreach row [lsort -real -index 0 [dict values $rows]] {
    puts [format "%9.1f %6d  %-8s  %-44s %-50s %s" {*}$row]
    if { [lindex $row 2] != "register" } {
      incr unregistered
    }
  }
  puts "unregistered unit outputs below $port_margin ps $unregistered"
}
