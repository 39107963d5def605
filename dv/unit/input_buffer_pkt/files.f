dv/unit/input_buffer_pkt/tb_input_buffer_pkt.vlt
rtl/rsf_pkg.sv
rtl/im/rsf_im_pkg.sv
rtl/common/rsf_fifo.sv
rtl/common/rsf_rr_pick.sv
rtl/common/rsf_ram_sp.sv
rtl/common/rsf_ram_1r1w.sv
rtl/common/rsf_secded_enc.sv
rtl/common/rsf_ram_inject.sv
rtl/common/rsf_secded_dec.sv
rtl/common/rsf_crc32.sv
rtl/common/rsf_counter.sv
rtl/im/rsf_input_buffer_queue.sv
rtl/pkt/rsf_pkt_hold.sv
rtl/im/rsf_input_buffer_queues.sv
rtl/im/rsf_input_buffer_write.sv
rtl/im/rsf_input_buffer_plan_items.sv
rtl/im/rsf_input_buffer_plan_accept.sv
rtl/im/rsf_input_buffer_plan.sv
rtl/im/rsf_input_buffer_banks.sv
rtl/im/rsf_input_buffer.sv
rtl/im/rsf_transfer_buffer.sv
rtl/im/rsf_transfer_stamps.sv
rtl/im/rsf_transfer_sync.sv
rtl/im/rsf_transfer.sv
formal/rsf_input_buffer_sva.sv
formal/rsf_input_buffer_write_contract.sv
formal/rsf_input_buffer_queues_contract.sv
formal/rsf_input_buffer_plan_contract.sv
formal/rsf_input_buffer_owners_contract.sv
dv/unit/input_buffer_pkt/crc_dpi.c
dv/unit/input_buffer_pkt/tb_input_buffer_pkt.sv
