[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
prove: depth 12
cover: depth 24

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS rsf_pkg.sv rsf_rr_pick.sv rsf_counter.sv rsf_reg_window.sv rsf_slot_timer.sv rsf_output_arbiter.sv rsf_output_arbiter_sva.sv rsf_output_arbiter_fv.sv --top rsf_output_arbiter_fv
prep -top rsf_output_arbiter_fv

[files]
../rtl/rsf_pkg.sv
../rtl/common/rsf_rr_pick.sv
../rtl/common/rsf_counter.sv
../rtl/common/rsf_reg_window.sv
../rtl/top/rsf_slot_timer.sv
../rtl/arb/rsf_output_arbiter.sv
rsf_output_arbiter_sva.sv
rsf_output_arbiter_fv.sv
