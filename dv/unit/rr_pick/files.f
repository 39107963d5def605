rtl/common/rsf_rr_pick.sv
dv/unit/rr_pick/tb_rr_pick.sv
