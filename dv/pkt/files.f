--timescale 1ns/1ps
+incdir+dv/pkt
-f rtl/rsf_fabric_pkt.f
dv/pkt/rsf_pkt_tb_pkg.sv
dv/pkt/tb_rsf_fabric_pkt.sv
dv/pkt/rsf_pkt_model.c
dv/pkt/rsf_pkt_reasm.c
dv/pkt/rsf_pkt_model_check.c
dv/pkt/rsf_pkt_regs.c
