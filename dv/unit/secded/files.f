rtl/common/rsf_secded_enc.sv
rtl/common/rsf_secded_dec.sv
dv/unit/secded/tb_secded.sv
