--timescale 1ns/1ps
+incdir+dv/pkt
rtl/rsf_pkg.sv
rtl/common/rsf_counter.sv
rtl/common/rsf_crc32.sv
rtl/common/rsf_ram_1r1w.sv
rtl/pkt/rsf_pkt_send.sv
rtl/pkt/rsf_pkt_reassembly_regs.sv
rtl/pkt/rsf_pkt_reasm_pkg.sv
rtl/pkt/rsf_pkt_reasm_desc.sv
rtl/pkt/rsf_pkt_reasm_sweep.sv
rtl/pkt/rsf_pkt_reasm_lists.sv
rtl/pkt/rsf_pkt_reassembly.sv
dv/pkt/rsf_pkt_tb_pkg.sv
dv/unit/pkt_reasm_check/reasm_check_bench.sv
dv/unit/pkt_reasm_check/tb_pkt_reasm_check.sv
dv/pkt/rsf_pkt_model.c
dv/pkt/rsf_pkt_reasm.c
dv/pkt/rsf_pkt_model_check.c
dv/pkt/rsf_pkt_regs.c
dv/model/rsf_tb_common.c
