rtl/rsf_pkg.sv
rtl/im/rsf_im_pkg.sv
rtl/common/rsf_crc32.sv
rtl/common/rsf_fifo.sv
rtl/common/rsf_ram_1r1w.sv
rtl/common/rsf_ram_sp.sv
rtl/common/rsf_reset_sync.sv
rtl/common/rsf_reset_gate.sv
rtl/common/rsf_rr_pick.sv
rtl/common/rsf_secded_dec.sv
rtl/common/rsf_secded_enc.sv
rtl/common/rsf_ram_inject.sv
rtl/port/rsf_egress_port.sv
rtl/port/rsf_ingress_port.sv
rtl/port/rsf_mcast_table.sv
rtl/common/rsf_counter.sv
rtl/common/rsf_reg_window.sv
rtl/im/rsf_input_buffer.sv
rtl/im/rsf_input_buffer_banks.sv
rtl/im/rsf_input_buffer_plan_items.sv
rtl/im/rsf_input_buffer_plan_accept.sv
rtl/im/rsf_input_buffer_plan.sv
rtl/im/rsf_input_buffer_queue.sv
rtl/im/rsf_input_buffer_queues.sv
rtl/im/rsf_input_buffer_write.sv
rtl/im/rsf_transfer_buffer.sv
rtl/im/rsf_transfer_stamps.sv
rtl/im/rsf_transfer_sync.sv
rtl/im/rsf_transfer.sv
rtl/im/rsf_input_module.sv
rtl/arb/rsf_control_network.sv
rtl/arb/rsf_input_arbiter.sv
rtl/arb/rsf_output_arbiter.sv
rtl/cm/rsf_central_module.sv
rtl/om/rsf_output_buffer_free_list.sv
rtl/om/rsf_output_buffer_link.sv
rtl/om/rsf_output_buffer_place.sv
rtl/om/rsf_output_buffer_order.sv
rtl/om/rsf_output_buffer_refs.sv
rtl/om/rsf_output_buffer_regs.sv
rtl/om/rsf_output_buffer_inject.sv
rtl/om/rsf_output_buffer_queue.sv
rtl/om/rsf_output_buffer_tx.sv
rtl/om/rsf_output_buffer_read_plan.sv
rtl/om/rsf_output_buffer_occupancy.sv
rtl/om/rsf_output_buffer_input.sv
rtl/om/rsf_output_buffer_events.sv
rtl/om/rsf_output_buffer_write_rows.sv
rtl/om/rsf_output_buffer.sv
rtl/om/rsf_output_module.sv
rtl/top/rsf_slot_timer.sv
rtl/top/rsf_link_delay.sv
rtl/top/rsf_regs.sv
rtl/top/rsf_module_restart.sv
rtl/top/rsf_fault_link_rate.sv
rtl/top/rsf_fault_manager.sv
rtl/top/rsf_fault_inject.sv
rtl/top/rsf_link_inject.sv
rtl/top/rsf_fabric_core.sv
rtl/top/rsf_fabric.sv
