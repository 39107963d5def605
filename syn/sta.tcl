define_corners WC BC
foreach library $::env(RSF_WC_LIBS) {
  read_liberty -corner WC $library
}
foreach library $::env(RSF_BC_LIBS) {
  read_liberty -corner BC $library
}
read_verilog $::env(RSF_NETLIST)
link_design $::env(DESIGN_NAME)
read_sdc $::env(SDC_FILE)

# Reset pins are left untimed here because the reset net is not buffered before placement and
# its slew would swamp every path through an asynchronous pin. Layout times them.
set async_pins [all_registers -async_pins]
if { [llength $async_pins] > 0 } {
  set_false_path -to $async_pins
}
set reset_ports [get_ports -quiet rst_ni]
if { [llength $reset_ports] > 0 } {
  set_false_path -from $reset_ports
}

# A path's pins run from its endpoint back to its source. A register launch starts at the
# clock port, so the launching flop is the pin before it.
proc path_line { path_end } {
  set pins [[$path_end path] pins]
  set source [lindex $pins end]
  if { [llength $pins] > 1 && [get_full_name $source] == "clk_i" } {
    set source [lindex $pins end-1]
  }
  return "[sta::format_time [$path_end slack] 1] [get_full_name $source] [get_full_name [$path_end pin]]"
}

proc worst_line { kind corner } {
  set ends [find_timing_paths -path_delay $kind -corner $corner -group_path_count 1 \
    -endpoint_path_count 1]
  if { [llength $ends] == 0 } {
    return "none"
  }
  return [path_line [lindex $ends 0]]
}

# A path from an input port to an output port is a feedthrough and is reported with its
# port-to-port delay, because its budget is the whole path between the two neighbours and not
# the output delay alone. Launched outputs are found after those paths are cut, because a list
# of every clock pin made OpenSTA crash on the transfer stage.
set data_ports [all_inputs -no_clocks]
set output_count [llength [all_outputs]]

proc output_paths { args } {
  global output_count
  if { $output_count == 0 } {
    return {}
  }
  return [find_timing_paths -path_delay max -corner WC {*}$args -to [all_outputs] \
    -group_path_count $output_count -endpoint_path_count 1]
}

# Arrival from the clock edge for a launch, delay from the input port for a feedthrough
proc output_figure { path_end feedthrough } {
  set arrival [$path_end data_arrival_time]
  if { $feedthrough } {
    set arrival [expr { $arrival - [[[$path_end path] start_path] arrival] }]
  }
  return $arrival
}

proc output_lines { kind paths feedthrough } {
  set worst "none"
  set worst_figure ""
  foreach path_end $paths {
    set figure [output_figure $path_end $feedthrough]
    set fields [path_line $path_end]
    set line "[sta::format_time $figure 1] [join [lrange $fields 1 2]]"
    puts "$kind $line"
    if { $worst_figure eq "" || $figure > $worst_figure } {
      set worst_figure $figure
      set worst $line
    }
  }
  return $worst
}

# CHECKS
puts "== unconstrained"
check_setup -verbose -unconstrained_endpoints

puts "== worst"
puts "setup WC [worst_line max WC]"
puts "hold BC [worst_line min BC]"
puts "setup endpoints failing [sta::endpoint_violation_count max]"
puts "hold endpoints failing [sta::endpoint_violation_count min]"

# Every endpoint under the margin, worst first, with its slack, source and end pin.
puts "== tight"
foreach path_end [find_timing_paths -path_delay max -corner WC \
    -slack_max $::env(RSF_TIGHT_PS) -group_path_count 200 -endpoint_path_count 1] {
  puts "tight [path_line $path_end]"
}

puts "== worst setup path"
report_checks -path_delay max -corner WC -fields {fanout cap slew} -digits 1

puts "== worst hold path"
report_checks -path_delay min -corner BC -digits 1

# Every output port with its latest arrival, then every feedthrough with its delay
puts "== outputs"
set through_worst "none"
if { [llength $data_ports] > 0 } {
  set through_worst [output_lines through [output_paths -from $data_ports] 1]
  set_false_path -from $data_ports -to [all_outputs]
}
set output_worst [output_lines arrival [output_paths] 0]
puts "output WC $output_worst"
puts "feedthrough WC $through_worst"

puts "== end"
