# keep the top's own sub-modules apart, so the netlist gives cells per sub-module
setattr -mod -set keep_hierarchy 1 $::env(DESIGN_NAME)/t:acg_* %M

if { ![env_var_exists_and_non_empty SYNTH_BLACKBOXES] } {
  return
}

proc cell_params { cell } {
  set params {}
  foreach line [split [tee -q -s result.string dump $cell] "\n"] {
    if { [regexp {^\s*parameter \\(\S+) (.*)$} $line -> name value] } {
      lappend params $name $value
    }
  }
  return $params
}

# The unit netlists are synthesized with their own defaults, so every black-box instance must
# elaborate to exactly those values. A probe instantiates each unit without overrides.
set probe $::env(OBJECTS_DIR)/acg_probe.sv
set file [open $probe w]
puts $file "module acg_probe;"
foreach unit $::env(SYNTH_BLACKBOXES) {
  puts $file "  $unit u_$unit ();"
}
puts $file "endmodule"
close $file
set slang_args [list -D SYNTHESIS --compat=vcs --ignore-assertions --top acg_probe \
  {*}[env_var_or_empty VERILOG_DEFINES]]
foreach unit $::env(SYNTH_BLACKBOXES) {
  lappend slang_args --blackboxed-module $unit
}
design -push
read_slang {*}$slang_args {*}$::env(VERILOG_FILES) $probe
set defaults [dict create]
foreach unit $::env(SYNTH_BLACKBOXES) {
  dict set defaults $unit [cell_params acg_probe/u_$unit]
}
design -pop

# OpenSTA reads no parameters on instances
foreach unit $::env(SYNTH_BLACKBOXES) {
  set names {}
  foreach cell [tee -q -s result.string select -list t:$unit] {
    if { [cell_params $cell] != [dict get $defaults $unit] } {
      error "$cell is elaborated with parameters other than the defaults of $unit"
    }
    set names [dict keys [cell_params $cell]]
  }
  foreach name $names {
    setparam -unset $name t:$unit
  }
}
