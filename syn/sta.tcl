foreach library $::env(RSF_LIBS) {
  read_liberty $library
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
set_false_path -from [get_ports rst_ni]

# CHECKS
puts "== unconstrained"
check_setup -verbose -unconstrained_endpoints

puts "== worst setup slack"
report_worst_slack -max -digits 1

puts "== total negative slack"
report_tns -digits 1

puts "== failing endpoints"
puts "endpoints [sta::endpoint_violation_count max]"

puts "== worst path"
report_checks -path_delay max -format full_clock_expanded -fields {fanout cap slew} -digits 1

puts "== worst path to a register"
report_checks -path_delay max -to [all_registers -data_pins] -format full -digits 1

puts "== end"
