rtl/rsf_pkg.sv
rtl/common/rsf_crc32.sv
rtl/common/rsf_ram_1r1w.sv
rtl/common/rsf_counter.sv
rtl/common/rsf_reg_window.sv
rtl/port/rsf_egress_port.sv
dv/unit/egress_port/crc_ref.c
dv/unit/egress_port/egress_bench.sv
dv/unit/egress_port/tb_egress_port.sv
