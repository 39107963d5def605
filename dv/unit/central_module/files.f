rtl/rsf_pkg.sv
rtl/common/rsf_counter.sv
rtl/common/rsf_reg_window.sv
rtl/common/rsf_crc32.sv
rtl/cm/rsf_central_module.sv
dv/unit/central_module/tb_central_module.sv
dv/unit/central_module/cell_crc.c
