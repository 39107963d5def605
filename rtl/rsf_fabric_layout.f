-f rtl/rsf_fabric.f
rtl/top/rsf_fabric_layout.sv
