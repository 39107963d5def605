--timescale 1ns/1ps
+incdir+dv/pkt
+incdir+dv/top
-f rtl/rsf_fabric_pkt.f
-f formal/rsf_output_buffer_contracts.f
-f formal/rsf_input_buffer_contracts.f
dv/top/rsf_tb_common_pkg.sv
dv/pkt/rsf_pkt_tb_pkg.sv
dv/pkt/tb_rsf_fabric_pkt.sv
dv/pkt/rsf_pkt_model.c
dv/pkt/rsf_pkt_reasm.c
dv/pkt/rsf_pkt_model_check.c
dv/pkt/rsf_pkt_regs.c
dv/model/rsf_tb_common.c
