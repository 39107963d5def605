foreach library $::env(RSF_WC_LIBS) {
  read_liberty $library
}
read_verilog $::env(RSF_NETLIST)
link_design rsf_fabric

# Every input is driven ideally. The receiving unit's own run already drives each of its inputs
# with the driving cell of the constraints, and an input bus folded into one port NAME_bits
# would see the load of every bit.
rename set_driving_cell sdc_set_driving_cell
proc set_driving_cell { args } {}

read_sdc $::env(SDC_FILE)
set_drive 0 [all_inputs]

# UNIT PINS
# Ports named INSTANCE__PIN are the pins of a unit cut out of the fabric, and every other port is
# a port of the fabric. An input here is a unit output, which arrives at the budget of its sender,
# and an output here is a unit input, which is required at the budget of its receiver.
set clk_period 2200
set unit_budget 440
set network_to_arbiter 350
set arbiter_to_network 1600
set next_mask_arrival 1300

# The link injection has no flop and is a feedthrough of at most 150.3 ps (silent_i to beat_o
# in its unit run). Its output keeps the 440 ps budget, so its inputs are required that much
# earlier and the sender carries the injection, as in the unit boundary table.
set link_inject_through 150.3

proc unit_ports { direction patterns } {
  set ports {}
  foreach pattern $patterns {
    foreach port [get_ports -quiet $pattern] {
      if { [get_property $port direction] == $direction } {
        lappend ports $port
      }
    }
  }
  return $ports
}

proc arrive { arrival patterns } {
  set ports [unit_ports input $patterns]
  if { [llength $ports] == 0 } {
    error "no unit output matches $patterns"
  }
  set_input_delay -max $arrival -clock clk $ports
}

proc require { required patterns } {
  global clk_period
  set ports [unit_ports output $patterns]
  if { [llength $ports] == 0 } {
    error "no unit input matches $patterns"
  }
  set_output_delay -max [expr { $clk_period - $required }] -clock clk $ports
}

set unit_outputs [unit_ports input {*__*}]
set unit_inputs [unit_ports output {*__*}]

arrive $unit_budget {*__*}
require $unit_budget {*__*}

# ARBITRATION ROUND
arrive $network_to_arbiter {*u_control_network__om_req_o* *u_control_network__im_gnt_o*
  *u_control_network__om_acc_o* *u_control_network__im_cnf_o* *u_control_network__im_xoff_o*}
arrive $arbiter_to_network {*u_arbiter__req_o* *u_arbiter__acc_o* *u_arbiter__gnt_o*
  *u_arbiter__cnf_o*}
require $arbiter_to_network {*u_control_network__im_req_i* *u_control_network__om_gnt_i*
  *u_control_network__im_acc_i* *u_control_network__om_cnf_i*}
require $network_to_arbiter {*u_arbiter__req_i* *u_arbiter__acc_i* *u_arbiter__gnt_i*
  *u_arbiter__cnf_i* *u_input_module.u_arbiter__xoff_i*}

# NEXT MASK
arrive $next_mask_arrival {*u_fault_manager__mask_next_o* *u_fault_manager__im_active_next_o*}
require $next_mask_arrival {*u_ingress__mask_next_i*}

# LINK INJECTION
require [expr { $unit_budget - $link_inject_through }] {*u_inject__*}

# MEASURED ARRIVALS
# With RSF_GLUE_ARRIVALS=measured the unit outputs arrive at the worst arrival of their unit run
# (Synthesis, Unit boundaries) instead of at the budget, and every requirement stays.
set measured {
  158.3 {*u_slot_timer__*}
  135.9 {*u_regs__ctrl_o*}
  394.3 {*u_regs__fm_req_o* *u_regs__cn_req_o* *u_regs__mc_req_o* *u_regs__inj_req_o*}
  419.2 {*u_regs__cm_req_o* *u_regs__im_req_o* *u_regs__om_req_o*}
  201.6 {*u_regs__prdata_o* *u_regs__pready_o* *u_regs__pslverr_o* *u_regs__irq_o*}
  149.1 {*u_fault_manager__mask_o* *u_fault_manager__im_active_o*}
  905.3 {*u_fault_manager__mask_next_o* *u_fault_manager__im_active_next_o*}
  162.3 {*u_fault_manager__epoch_o* *u_fault_manager__irq_o* *u_fault_manager__reg_rsp_o*}
  354.0 {*u_fault_inject__*}
  299.6 {*u_fault_inject__link_*}
  331.4 {*u_fault_inject__setup_*}
  140.9 {*u_fault_inject__cm_fail_o* *u_fault_inject__cm_silent_o*}
  274.2 {*u_fault_inject__msg_inject_o*}
  202.5 {*u_control_network__*_o*}
  118.1 {*u_control_network__reg_rsp_o* *u_central_module__*}
  131.8 {*u_delay__beat_o*}
  392.0 {*u_ingress__admit_o*}
  265.6 {*u_ingress__cell_o*}
  245.6 {*u_ingress__cell_valid_o*}
  305.1 {*u_ingress__lookup_group_o*}
  246.2 {*u_ingress__lookup_valid_o*}
  118.1 {*u_ingress__reg_rsp_o*}
  329.9 {*u_ingress__s_axis_tready_o*}
  411.2 {*u_mcast_table__lookup_map_o*}
  370.8 {*u_mcast_table__reg_rsp_o*}
  321.4 {*u_input_module.u_buffer__*}
  1502.2 {*u_arbiter__req_o*}
  837.5 {*u_arbiter__acc_o*}
  118.1 {*u_arbiter__plan_valid_o* *u_arbiter__reg_rsp_o* *u_arbiter__parity_error_o*}
  135.9 {*u_arbiter__plan_o*}
  1216.0 {*u_arbiter__gnt_o*}
  512.9 {*u_arbiter__cnf_o*}
  118.1 {*u_transfer__direct_o* *u_transfer__cm_o* *u_transfer__cm_setup_o* *u_transfer__reg_rsp_o*}
  302.8 {*u_transfer__ecc_corrected_o* *u_transfer__ecc_drop_o*}
  107.6 {*u_output_module.u_buffer__beat_data_o* *u_output_module.u_buffer__beat_side_o*}
  292.7 {*u_output_module.u_buffer__beat_valid_o* *u_output_module.u_buffer__beat_last_o*}
  139.0 {*u_output_module.u_buffer__xoff_o* *u_output_module.u_buffer__drained_o*
    *u_output_module.u_buffer__err_o* *u_output_module.u_buffer__reg_rsp_o*}
  381.5 {*u_egress__beat_ready_o*}
  252.8 {*u_egress__idle_o* *u_egress__reg_rsp_o*}
  539.4 {*u_egress__m_axis_tdata_o* *u_egress__m_axis_tlast_o*}
  410.4 {*u_egress__m_axis_tuser_o* *u_egress__m_axis_tvalid_o*}
}

set arrivals [expr { [info exists ::env(RSF_GLUE_ARRIVALS)] ? $::env(RSF_GLUE_ARRIVALS) : "budget" }]
if { $arrivals eq "measured" } {
  foreach {arrival patterns} $measured {
    arrive $arrival $patterns
  }
} elseif { $arrivals ne "budget" } {
  error "RSF_GLUE_ARRIVALS must be budget or measured"
}
puts "arrivals $arrivals"

# RESETS
# Resets stay untimed before layout, as in the unit runs.
set async_pins [all_registers -async_pins]
if { [llength $async_pins] > 0 } {
  set_false_path -to $async_pins
}
set_false_path -from [get_ports rst_ni]
set_false_path -from [unit_ports input {*__*rst_no*}]
set_false_path -to [unit_ports output {*__rst_ni* *__keep_rst_ni*}]

# REPORTS
# A path is named by its start and end pins, with the cells between them in order.
proc path_cells { path_end } {
  set cells {}
  foreach pin [lreverse [[$path_end path] pins]] {
    if { [get_property $pin direction] == "output" && ![$pin is_top_level_port] } {
      lappend cells [get_property [$pin instance] ref_name]
    }
  }
  return $cells
}

proc path_line { path_end } {
  set pins [[$path_end path] pins]
  set cells [path_cells $path_end]
  return "[sta::format_time [$path_end slack] 1] [get_full_name [lindex $pins end]]\
    [get_full_name [$path_end pin]] [llength $cells] [join $cells ,]"
}

# Every port is a fabric port or a unit pin, so every endpoint has a budget. OpenSTA's own
# unconstrained-endpoint check did not finish in ten minutes on this netlist.
set fabric_ports [get_ports -quiet {clk_i rst_ni s_axis_* m_axis_* p* irq_o}]
set port_count [llength [get_ports *]]
puts "ports $port_count, [llength $unit_outputs] unit outputs, [llength $unit_inputs] unit inputs"
puts "== unconstrained"
set counted [expr { [llength $fabric_ports] + [llength $unit_outputs] + [llength $unit_inputs] }]
if { $counted != $port_count } {
  puts "[expr { $port_count - $counted }] of $port_count ports are neither fabric ports nor unit pins"
}

puts "== worst"
set worst [find_timing_paths -path_delay max -group_path_count 1 -endpoint_path_count 1]
if { [llength $worst] == 0 } {
  error "no setup path"
}
set fields [path_line [lindex $worst 0]]
puts "setup WC [join [lrange $fields 0 2]]"
puts "setup endpoints failing [sta::endpoint_violation_count max]"

# Every endpoint under the margin, folded by bus and instance index: worst slack, endpoints,
# end bus, and the start bus, depth and cells of its worst path.
puts "== groups"
set margin [expr { $::env(RSF_GLUE_MARGIN_PS) - 0.01 }]
set group_slack [dict create]
foreach path_end [find_timing_paths -path_delay max -slack_max $margin -group_path_count 1000000 \
    -endpoint_path_count 1] {
  set line [path_line $path_end]
  set bus [regsub -all {\[[0-9]+\]} [lindex $line 2] {[*]}]
  dict incr group_count $bus
  if { ![dict exists $group_slack $bus] || [lindex $line 0] < [dict get $group_slack $bus] } {
    dict set group_slack $bus [lindex $line 0]
    dict set group_line $bus $line
  }
}
foreach bus [lsort -command {apply {{a b} {
    upvar group_slack slack
    expr { [dict get $slack $a] < [dict get $slack $b] ? -1 : 1 }
  }}} [dict keys $group_slack]] {
  set line [dict get $group_line $bus]
  set start [regsub -all {\[[0-9]+\]} [lindex $line 1] {[*]}]
  puts "group [lindex $line 0] [dict get $group_count $bus] $bus $start [lrange $line 3 end]"
}

puts "== worst setup path"
report_checks -path_delay max -fields {fanout cap slew} -digits 1

puts "== end"
