[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS rsf_pkg.sv rsf_counter.sv rsf_reg_window.sv rsf_control_network.sv rsf_control_network_sva.sv rsf_control_network_fv.sv --top rsf_control_network_fv
prep -top rsf_control_network_fv

[files]
../rtl/rsf_pkg.sv
../rtl/common/rsf_counter.sv
../rtl/common/rsf_reg_window.sv
../rtl/arb/rsf_control_network.sv
rsf_control_network_sva.sv
rsf_control_network_fv.sv
