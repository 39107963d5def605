rtl/rsf_pkg.sv
rtl/common/rsf_rr_pick.sv
rtl/arb/rsf_arb_counter.sv
rtl/arb/rsf_input_arbiter.sv
rtl/arb/rsf_output_arbiter.sv
rtl/arb/rsf_control_network.sv
dv/unit/protocol_replay/tb_protocol_replay.sv
