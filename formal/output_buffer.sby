[tasks]
queue
rows
packet
refs
reuse

[options]
queue: mode prove
queue: depth 2
rows: mode bmc
rows: depth 16
packet: mode bmc
packet: depth 14
refs: mode prove
refs: depth 6
reuse: mode cover
reuse: depth 22

[engines]
queue: smtbmc bitwuzla
rows: smtbmc bitwuzla
packet: smtbmc bitwuzla
refs: smtbmc yices
reuse: smtbmc yices

[script]
queue: read_slang -D SYNTHESIS rsf_pkg.sv rsf_ram_1r1w.sv rsf_output_buffer_free_list.sv rsf_output_buffer_queue.sv rsf_output_buffer_queue_sva.sv rsf_free_list_sva.sv rsf_output_buffer_queue_fv.sv --top rsf_output_buffer_queue_fv
queue: prep -top rsf_output_buffer_queue_fv
rows: read_slang -D SYNTHESIS rsf_pkg.sv rsf_ram_1r1w.sv rsf_counter.sv rsf_reg_window.sv rsf_ram_sp.sv rsf_output_buffer_link.sv rsf_output_buffer_free_list.sv rsf_output_buffer_queue.sv rsf_output_buffer_place.sv rsf_output_buffer_read_plan.sv rsf_output_buffer_occupancy.sv rsf_output_buffer_refs.sv rsf_output_buffer_order.sv rsf_secded_enc.sv rsf_secded_dec.sv rsf_output_buffer_desc.sv rsf_output_buffer_desc_plan.sv rsf_ram_inject.sv rsf_output_buffer_inject.sv rsf_output_buffer_regs.sv rsf_output_buffer_tx.sv rsf_output_buffer_input.sv rsf_output_buffer_events.sv rsf_output_buffer_write_rows.sv rsf_output_buffer.sv rsf_slot_timer.sv rsf_output_buffer_queue_sva.sv rsf_output_buffer_request_sva.sv rsf_output_buffer_sva.sv rsf_output_buffer_refs_sva.sv rsf_free_list_sva.sv rsf_output_buffer_fv.sv --top rsf_output_buffer_fv
packet: read_slang -D SYNTHESIS rsf_pkg.sv rsf_ram_1r1w.sv rsf_counter.sv rsf_reg_window.sv rsf_ram_sp.sv rsf_output_buffer_link.sv rsf_output_buffer_free_list.sv rsf_output_buffer_queue.sv rsf_output_buffer_place.sv rsf_output_buffer_read_plan.sv rsf_output_buffer_occupancy.sv rsf_output_buffer_refs.sv rsf_output_buffer_order.sv rsf_secded_enc.sv rsf_secded_dec.sv rsf_output_buffer_desc.sv rsf_output_buffer_desc_plan.sv rsf_ram_inject.sv rsf_output_buffer_inject.sv rsf_output_buffer_regs.sv rsf_output_buffer_tx.sv rsf_output_buffer_input.sv rsf_output_buffer_events.sv rsf_output_buffer_write_rows.sv rsf_output_buffer.sv rsf_slot_timer.sv rsf_output_buffer_queue_sva.sv rsf_output_buffer_request_sva.sv rsf_output_buffer_sva.sv rsf_output_buffer_refs_sva.sv rsf_free_list_sva.sv rsf_output_buffer_fv.sv -G PACKET=1 --top rsf_output_buffer_fv
reuse: read_slang -D SYNTHESIS rsf_pkg.sv rsf_ram_1r1w.sv rsf_counter.sv rsf_reg_window.sv rsf_ram_sp.sv rsf_output_buffer_link.sv rsf_output_buffer_free_list.sv rsf_output_buffer_queue.sv rsf_output_buffer_place.sv rsf_output_buffer_read_plan.sv rsf_output_buffer_occupancy.sv rsf_output_buffer_refs.sv rsf_output_buffer_order.sv rsf_secded_enc.sv rsf_secded_dec.sv rsf_output_buffer_desc.sv rsf_output_buffer_desc_plan.sv rsf_ram_inject.sv rsf_output_buffer_inject.sv rsf_output_buffer_regs.sv rsf_output_buffer_tx.sv rsf_output_buffer_input.sv rsf_output_buffer_events.sv rsf_output_buffer_write_rows.sv rsf_output_buffer.sv rsf_slot_timer.sv rsf_output_buffer_queue_sva.sv rsf_output_buffer_request_sva.sv rsf_output_buffer_sva.sv rsf_output_buffer_refs_sva.sv rsf_free_list_sva.sv rsf_output_buffer_fv.sv --top rsf_output_buffer_fv
refs: read_slang -D SYNTHESIS rsf_pkg.sv rsf_ram_1r1w.sv rsf_output_buffer_refs.sv rsf_output_buffer_refs_sva.sv rsf_output_buffer_refs_fv.sv --top rsf_output_buffer_refs_fv
rows: prep -top rsf_output_buffer_fv
packet: prep -top rsf_output_buffer_fv
reuse: prep -top rsf_output_buffer_fv
refs: prep -top rsf_output_buffer_refs_fv
memory_map
opt -fast

[files]
../rtl/rsf_pkg.sv
../rtl/common/rsf_ram_1r1w.sv
../rtl/common/rsf_counter.sv
../rtl/common/rsf_reg_window.sv
cut/rsf_ram_sp.sv
cut/rsf_output_buffer_link.sv
../rtl/om/rsf_output_buffer_free_list.sv
../rtl/om/rsf_output_buffer_queue.sv
../rtl/om/rsf_output_buffer_place.sv
../rtl/om/rsf_output_buffer_read_plan.sv
../rtl/om/rsf_output_buffer_occupancy.sv
../rtl/om/rsf_output_buffer_refs.sv
../rtl/om/rsf_output_buffer_order.sv
../rtl/common/rsf_secded_enc.sv
../rtl/common/rsf_secded_dec.sv
../rtl/om/rsf_output_buffer_desc.sv
../rtl/om/rsf_output_buffer_desc_plan.sv
../rtl/common/rsf_ram_inject.sv
../rtl/om/rsf_output_buffer_inject.sv
../rtl/om/rsf_output_buffer_regs.sv
cut/rsf_output_buffer_tx.sv
../rtl/om/rsf_output_buffer_input.sv
../rtl/om/rsf_output_buffer_events.sv
../rtl/om/rsf_output_buffer_write_rows.sv
../rtl/om/rsf_output_buffer.sv
../rtl/top/rsf_slot_timer.sv
rsf_output_buffer_queue_sva.sv
rsf_output_buffer_request_sva.sv
rsf_output_buffer_sva.sv
rsf_output_buffer_refs_sva.sv
rsf_free_list_sva.sv
rsf_output_buffer_fv.sv
rsf_output_buffer_refs_fv.sv
rsf_output_buffer_queue_fv.sv
