# ASAP7 libraries are in picoseconds and femtofarads. The flow reads the clk_period line to
# give ABC its delay target, so keep that name and a plain number.
set clk_period 2200
set input_delay_max 440
set input_delay_min 50
set port_load 4

# Every receiver times its inputs from 440 ps after the edge (input_delay_max), so an output
# that feeds another unit must arrive by then, and its maximum delay is the rest of the cycle.
# Every receiver's hold repair assumes that its inputs change no earlier than 100 ps after the
# edge (the minimum input delay on clk_neighbour below), so an output is held that long: on
# clk_neighbour the minimum delay is the insertion less 100 ps.
set unit_arrival_max 440
set unit_arrival_min 100
set output_delay_max [expr { $clk_period - $unit_arrival_max }]

# Clock insertion delay of the neighbouring units. The minimum port delays are referenced to a
# virtual clock this late, because the flop on the far side of every port sits behind a clock
# tree just as the flops of this unit do. The smallest insertion measured is 52 ps (output
# arbiter at BC, extracted after routing). The figure is kept below that, because a launch later
# than a unit's own clock would make its input hold check optimistic. SDC latency cannot differ
# by corner, so WC hold on port-fed flops is checked with margin.
set clock_insertion 50
set output_delay_min [expr { $clock_insertion - $unit_arrival_min }]

# CLOCK
# A module without clk_i (the link error injection) is timed against a virtual clock of the same
# period, so its ports keep the budgets of the registers around it.
set clock_ports [get_ports -quiet clk_i]
if { [llength $clock_ports] > 0 } {
  create_clock -name clk -period $clk_period $clock_ports
} else {
  create_clock -name clk -period $clk_period
}

# A virtual clock cannot be propagated, so this source latency still applies after the flow
# propagates every clock at clock tree synthesis.
create_clock -name clk_neighbour -period $clk_period
set_clock_latency -source $clock_insertion [get_clocks clk_neighbour]

# PORTS
# Maximum budgets stay on the ideal edge of clk. The output minimum delays move with the inputs
# because the receiving flop is also late by the insertion delay. This costs nothing at a unit
# whose own insertion is at least the figure above.
set data_inputs [all_inputs -no_clocks]

set_input_delay -max $input_delay_max -clock clk $data_inputs
set_input_delay -min $input_delay_min -clock clk_neighbour -add_delay $data_inputs
set_output_delay -max $output_delay_max -clock clk [all_outputs]
set_output_delay -min $output_delay_min -clock clk_neighbour -add_delay [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load $port_load [all_outputs]

# DIE PORTS
# These outputs leave the die through the line-card and APB interfaces and have no receiver
# on it. They keep the interface budget instead of the unit rule: valid 440 ps before the next
# edge, and held only until the ideal edge (the 50 ps minimum delay on clk_neighbour cancels its
# latency). The ingress port's tready is among them because the laid-out build is the cell
# build. In the packet build the segmenter does not take that tready, but forms its own from
# ready_base_o and ready_bypass_o with the input buffer's take.
set die_outputs {}
switch -- [current_design] {
  rsf_ingress_port -
  rsf_pkt_segmenter {
    set die_outputs [get_ports -quiet {s_axis_tready_o*}]
  }
  rsf_egress_port -
  rsf_output_module -
  rsf_pkt_reassembly {
    set die_outputs [get_ports -quiet {m_axis_t*}]
  }
  rsf_regs {
    set die_outputs [get_ports -quiet {prdata_o* pready_o pslverr_o irq_o}]
  }
  rsf_pkt_reg_area {
    set die_outputs [get_ports -quiet {prdata_o* pready_o pslverr_o}]
  }
}
if { [llength $die_outputs] > 0 } {
  set_output_delay -max 440 -clock clk $die_outputs
  set_output_delay -min 50 -clock clk_neighbour -add_delay $die_outputs
}

# SPLIT PORTS
# Some ports divide the cycle with their neighbour elsewhere than at 440 ps. The sections below
# put them in these lists with their maximum delay, and the end of the file applies them.
set split_inputs {}
set split_outputs {}

# SUBMODULES
# The buffers and the transfer stage are laid out by their submodules. Most of their ports stay
# inside the unit, and some paths run from an input to an output with no register (the SECDED
# decoder, the CRC, the reference and occupancy sums), which the unit arrival would leave no time.
# Their outputs are due 440 ps before the next edge instead, so that the parent's logic behind
# them keeps the 440 ps that its logic in front of them has. The few that leave the unit are
# timed under the unit rule in the parent's own synthesis run.
switch -glob -- [current_design] {
  rsf_output_buffer_desc -
  rsf_output_buffer_pkt {
  }
  rsf_input_buffer_* -
  rsf_transfer_* -
  rsf_output_buffer_* -
  rsf_secded_* -
  rsf_crc32 {
    set split_outputs [all_outputs]
    set split_output_delay 440
  }
}

# ARBITRATION ROUND
# The arbiters answer each message in the cycle it arrives, and the one register of every hop
# is in the control network. These ports split that cycle at the arrival times below instead of
# at 440 ps, because a register in an arbiter would add a cycle to its hop and break the round.
# The network's side is 350 ps because its flops launch one clock insertion late after clock tree
# synthesis (312.3 ps at WC on the layout build), while the budget is on the ideal edge.
set network_to_arbiter 350
set arbiter_to_network 1600

switch -- [current_design] {
  rsf_input_arbiter {
    set split_inputs [get_ports {gnt_i* cnf_i* xoff_i*}]
    set split_outputs [get_ports {req_o* acc_o*}]
    set split_input_delay $network_to_arbiter
    set split_output_delay [expr { $clk_period - $arbiter_to_network }]
  }
  rsf_output_arbiter {
    set split_inputs [get_ports {req_i* acc_i*}]
    set split_outputs [get_ports {gnt_o* cnf_o*}]
    set split_input_delay $network_to_arbiter
    set split_output_delay [expr { $clk_period - $arbiter_to_network }]
  }
  rsf_control_network {
    set split_inputs [get_ports {im_req_i* om_gnt_i* im_acc_i* om_cnf_i*}]
    set split_outputs [get_ports {om_req_o* im_gnt_o* om_acc_o* im_cnf_o* im_xoff_o*}]
    set split_input_delay $arbiter_to_network
    set split_output_delay [expr { $clk_period - $network_to_arbiter }]
  }
}

# NEXT MASK
# The fault manager hands the ingress ports the value its masks take at the next edge, which
# the ports only register. The output is combinational from the phase and a restart write by
# design, so the boundary is split late and the receiving cone gets the rest of the cycle.
set next_mask_arrival 1300

switch -- [current_design] {
  rsf_fault_manager {
    set split_outputs [get_ports {mask_next_o* im_active_next_o*}]
    set split_output_delay [expr { $clk_period - $next_mask_arrival }]
  }
  rsf_ingress_port {
    set split_inputs [get_ports {mask_next_i*}]
    set split_input_delay $next_mask_arrival
  }
}

# LINK INJECTION
# The link injection is an XOR on the wire of every link and has no register. Its inputs are
# therefore due 200 ps before the 440 ps at which its receivers expect the link, and the link
# outputs of its senders and the fault injection's link controls must arrive that early.
set link_inject_budget 200
set link_arrival [expr { $unit_arrival_max - $link_inject_budget }]

switch -- [current_design] {
  rsf_link_inject {
    set split_inputs $data_inputs
    set split_input_delay $link_arrival
  }
  rsf_transfer {
    set split_outputs [get_ports {direct_o* cm_o*}]
    set split_output_delay [expr { $clk_period - $link_arrival }]
  }
  rsf_central_module {
    set split_outputs [get_ports {out_o*}]
    set split_output_delay [expr { $clk_period - $link_arrival }]
  }
  rsf_fault_inject {
    set split_outputs [get_ports {link_*_o* cm_fail_o* cm_silent_o*}]
    set split_output_delay [expr { $clk_period - $link_arrival }]
  }
}

# A delay set without -add_delay replaces every delay of the port, so the minimum is set again.
if { [llength $split_inputs] > 0 } {
  set_input_delay -max $split_input_delay -clock clk $split_inputs
  set_input_delay -min $input_delay_min -clock clk_neighbour -add_delay $split_inputs
}
if { [llength $split_outputs] > 0 } {
  set_output_delay -max $split_output_delay -clock clk $split_outputs
  set_output_delay -min $output_delay_min -clock clk_neighbour -add_delay $split_outputs
}
