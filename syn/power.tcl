foreach lib $::env(ACG_LIBS) {
  read_liberty $lib
}
read_verilog $::env(ACG_NETLIST)
link_design $::env(ACG_TOP)
read_sdc $::env(ACG_SDC)
read_saif -scope $::env(ACG_TOP) $::env(ACG_SAIF)

puts "== annotation"
report_activity_annotation
puts [format "nets %d" [llength [get_nets *]]]

puts "== power"
report_power -digits 6
