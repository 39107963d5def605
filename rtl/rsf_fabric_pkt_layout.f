-f rtl/rsf_fabric_pkt.f
rtl/top/rsf_fabric_pkt_layout.sv
