# The neighbours' clock insertion delay is taken as ACG_IO_LATENCY picoseconds, so that the
# hold repair does not pad every input by the capturing register's own insertion delay.
set io_latency 150
if { [info exists ::env(ACG_IO_LATENCY)] } {
  set io_latency $::env(ACG_IO_LATENCY)
}
set_clock_latency -source $io_latency [get_clocks io_clock]
