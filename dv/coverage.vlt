`verilator_config
// measure the design only
coverage_off -file "dv/*"
