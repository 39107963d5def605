rtl/rsf_pkg.sv
rtl/common/rsf_ram_1r1w.sv
rtl/common/rsf_ram_sp.sv
rtl/port/rsf_mcast_table.sv
dv/unit/mcast_table/tb_mcast_table.sv
