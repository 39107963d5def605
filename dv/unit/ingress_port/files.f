rtl/rsf_pkg.sv
rtl/common/rsf_ram_1r1w.sv
rtl/common/rsf_ram_sp.sv
rtl/port/rsf_mcast_table.sv
rtl/common/rsf_counter.sv
rtl/common/rsf_reg_window.sv
rtl/port/rsf_ingress_port.sv
dv/unit/ingress_port/ingress_bench.sv
dv/unit/ingress_port/tb_ingress_port.sv
