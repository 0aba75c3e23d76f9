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
read_verilog $::env(ACG_NETLIST)
link_design $::env(ACG_TOP)
read_sdc $::env(ACG_SDC)
if { $repaired } {
  source $::env(ACG_RC)
  repair_design
  repair_timing -setup -repair_tns 0 -skip_last_gasp
}

# leaf cells and their area below a hierarchical instance
proc leaf_stats { pattern } {
  set count 0
  set area 0.0
  foreach cell [get_cells -quiet $pattern] {
    if { [get_property $cell is_hierarchical] } {
      lassign [leaf_stats "[get_full_name $cell]/*"] sub_count sub_area
      incr count $sub_count
      set area [expr { $area + $sub_area }]
    } else {
      incr count
      set area [expr { $area + [get_property [get_lib_cells -of_objects $cell] area] }]
    }
  }
  return [list $count $area]
}

proc print_instances { pattern depth } {
  foreach cell [get_cells -quiet $pattern] {
    if { ![get_property $cell is_hierarchical] } {
      continue
    }
    set name [get_full_name $cell]
    lassign [leaf_stats "$name/*"] count area
    puts [format "%-40s %-28s %9d %12.1f" $name [get_property $cell ref_name] $count $area]
    if { $depth > 1 } {
      print_instances "$name/*" [expr { $depth - 1 }]
    }
  }
}

lassign [leaf_stats *] total_count total_area
puts "== cells"
puts $total_count
puts "== area"
puts [format "%.1f um2" $total_area]
puts "== cells per instance"
puts [format "%-40s %-28s %9s %12s" instance module cells area]
print_instances * 2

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
