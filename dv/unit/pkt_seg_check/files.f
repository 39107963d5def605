--timescale 1ns/1ps
+incdir+dv/pkt
rtl/rsf_pkg.sv
rtl/common/rsf_counter.sv
rtl/pkt/rsf_pkt_segmenter.sv
dv/pkt/rsf_pkt_tb_pkg.sv
dv/unit/pkt_seg_check/seg_check_bench.sv
dv/unit/pkt_seg_check/tb_pkt_seg_check.sv
dv/pkt/rsf_pkt_model.c
dv/pkt/rsf_pkt_reasm.c
dv/pkt/rsf_pkt_model_check.c
dv/pkt/rsf_pkt_regs.c
dv/model/rsf_tb_common.c
