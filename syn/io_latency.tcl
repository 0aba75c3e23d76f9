# The neighbours' clock insertion delay is taken as ACG_IO_LATENCY picoseconds, so that the
# hold repair does not pad every input by the capturing register's own insertion delay.
set io_latency 150
if { [info exists ::env(ACG_IO_LATENCY)] } {
  set io_latency $::env(ACG_IO_LATENCY)
}
set_clock_latency -source $io_latency [get_clocks io_clock]

# The hold repair of clock tree synthesis stops at 20% of the instance count by default.
# ACG_HOLD_BUFFER_PERCENT (100 from syn/pnr.sh) raises that limit for units whose ports need more
# hold buffers.
if { [info exists ::env(ACG_HOLD_BUFFER_PERCENT)] } {
  rename repair_timing_helper acg_flow_repair_timing
  proc repair_timing_helper { args } {
    acg_flow_repair_timing {*}$args -max_buffer_percent $::env(ACG_HOLD_BUFFER_PERCENT)
  }
}
