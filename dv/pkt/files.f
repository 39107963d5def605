--timescale 1ns/1ps
+incdir+dv/pkt
+incdir+dv/top
-f rtl/rsf_fabric_pkt.f
formal/rsf_output_buffer_request_sva.sv
formal/rsf_output_buffer_free_contract.sv
formal/rsf_output_buffer_queue_contract.sv
formal/rsf_output_buffer_refs_contract.sv
formal/rsf_output_buffer_plan_contract.sv
formal/rsf_output_buffer_desc_contract.sv
formal/rsf_output_buffer_write_contract.sv
formal/rsf_output_buffer_conservation_sva.sv
dv/top/rsf_tb_common_pkg.sv
dv/pkt/rsf_pkt_tb_pkg.sv
dv/pkt/tb_rsf_fabric_pkt.sv
dv/pkt/rsf_pkt_model.c
dv/pkt/rsf_pkt_reasm.c
dv/pkt/rsf_pkt_model_check.c
dv/pkt/rsf_pkt_regs.c
dv/model/rsf_tb_common.c
