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
