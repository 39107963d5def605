rtl/rsf_pkg.sv
rtl/common/rsf_counter.sv
rtl/pkt/rsf_pkt_segmenter.sv
dv/unit/pkt_segmenter/pkt_segmenter_bench.sv
dv/unit/pkt_segmenter/tb_pkt_segmenter.sv
