foreach lib $::env(ACG_LIBS) {
  read_liberty $lib
}
foreach netlist $::env(ACG_NETLIST) {
  read_verilog $netlist
}
link_design $::env(ACG_TOP)
read_sdc $::env(ACG_SDC)
read_saif -scope $::env(ACG_TOP) $::env(ACG_SAIF)

puts "== annotation"
report_activity_annotation
puts [format "nets %d" [llength [get_nets -hierarchical *]]]

puts "== power"
report_power -digits 6

# the units and the glue of a linked endpoint
set blocks [get_cells -quiet -filter is_hierarchical==1 {u_core/* u_core/g_requester.*}]
if { $blocks != {} } {
  puts "== power per instance"
  report_power -instances $blocks -digits 6
}
