rtl/rsf_pkg.sv
rtl/common/rsf_counter.sv
rtl/pkt/rsf_pkt_segmenter.sv
