rtl/common/rsf_crc32.sv
dv/unit/crc32/tb_crc32.sv
dv/unit/crc32/crc32_ref.c
