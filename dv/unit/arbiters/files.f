+incdir+dv/unit/arbiters
rtl/rsf_pkg.sv
rtl/common/rsf_rr_pick.sv
rtl/common/rsf_counter.sv
rtl/common/rsf_reg_window.sv
rtl/arb/rsf_input_arbiter.sv
rtl/arb/rsf_output_arbiter.sv
rtl/arb/rsf_control_network.sv
dv/model/rsf_arb_model.c
dv/unit/arbiters/arb_bench.sv
dv/unit/arbiters/tb_arbiters.sv
