rtl/rsf_pkg.sv
rtl/common/rsf_rr_pick.sv
rtl/common/rsf_counter.sv
rtl/common/rsf_reg_window.sv
rtl/arb/rsf_input_arbiter.sv
rtl/arb/rsf_output_arbiter.sv
rtl/arb/rsf_control_network.sv
dv/unit/protocol_replay/tb_protocol_replay.sv
dv/unit/protocol_replay/trace_files.c
