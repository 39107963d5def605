rtl/rsf_pkg.sv
rtl/common/rsf_counter.sv
rtl/common/rsf_reg_window.sv
rtl/common/rsf_crc32.sv
rtl/common/rsf_ram_sp.sv
rtl/common/rsf_ram_1r1w.sv
rtl/common/rsf_secded_enc.sv
rtl/common/rsf_ram_inject.sv
rtl/common/rsf_secded_dec.sv
rtl/om/rsf_output_buffer_link.sv
rtl/om/rsf_output_buffer_free_list.sv
rtl/om/rsf_output_buffer_queue.sv
rtl/om/rsf_output_buffer_place.sv
rtl/om/rsf_output_buffer_order.sv
rtl/om/rsf_output_buffer_refs.sv
rtl/om/rsf_output_buffer_regs.sv
rtl/om/rsf_output_buffer_inject.sv
rtl/om/rsf_output_buffer_tx.sv
rtl/om/rsf_output_buffer_read_plan.sv
rtl/om/rsf_output_buffer_occupancy.sv
rtl/om/rsf_output_buffer_desc.sv
rtl/om/rsf_output_buffer_desc_plan.sv
rtl/om/rsf_output_buffer_input.sv
rtl/om/rsf_output_buffer_events.sv
rtl/om/rsf_output_buffer.sv
formal/rsf_free_list_sva.sv
formal/rsf_output_buffer_refs_sva.sv
formal/rsf_output_buffer_queue_sva.sv
formal/rsf_output_buffer_request_sva.sv
formal/rsf_output_buffer_sva.sv
formal/rsf_output_buffer_free_contract.sv
formal/rsf_output_buffer_queue_contract.sv
formal/rsf_output_buffer_refs_contract.sv
formal/rsf_output_buffer_plan_contract.sv
formal/rsf_output_buffer_desc_contract.sv
formal/rsf_output_buffer_write_contract.sv
formal/rsf_output_buffer_conservation_sva.sv
dv/unit/output_buffer_pkt/tb_output_buffer_pkt.sv
dv/unit/output_buffer/cell_crc.c
