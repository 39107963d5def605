[tasks]
cells
packet pkt
cells_rows deep rows_check
packet_rows pkt deep rows_check
cells_counts deep counts_check
packet_counts pkt deep counts_check
reuse
packet_reuse pkt

[options]
cells: mode bmc
cells: depth 7
packet: mode bmc
packet: depth 7
reuse: mode cover
reuse: depth 12
packet_reuse: mode cover
packet_reuse: depth 12
rows_check: mode bmc
rows_check: depth 12
counts_check: mode bmc
counts_check: depth 10

[engines]
~deep: smtbmc yices
deep: smtbmc bitwuzla

[script]
pkt: read_slang -D SYNTHESIS -G PACKET=1 rsf_pkg.sv rsf_im_pkg.sv rsf_fifo.sv rsf_rr_pick.sv rsf_ram_sp.sv rsf_ram_1r1w.sv rsf_secded_enc.sv rsf_ram_inject.sv rsf_counter.sv rsf_input_buffer_queue.sv rsf_pkt_hold.sv rsf_input_buffer_queues.sv rsf_input_buffer_write.sv rsf_input_buffer_plan_items.sv rsf_input_buffer_plan_accept.sv rsf_input_buffer_plan.sv rsf_input_buffer_banks.sv rsf_input_buffer.sv rsf_slot_timer.sv rsf_input_buffer_sva.sv rsf_input_buffer_fv.sv --top rsf_input_buffer_fv
~pkt: read_slang -D SYNTHESIS rsf_pkg.sv rsf_im_pkg.sv rsf_fifo.sv rsf_rr_pick.sv rsf_ram_sp.sv rsf_ram_1r1w.sv rsf_secded_enc.sv rsf_ram_inject.sv rsf_counter.sv rsf_input_buffer_queue.sv rsf_input_buffer_queues.sv rsf_input_buffer_write.sv rsf_input_buffer_plan_items.sv rsf_input_buffer_plan_accept.sv rsf_input_buffer_plan.sv rsf_input_buffer_banks.sv rsf_input_buffer.sv rsf_slot_timer.sv rsf_input_buffer_sva.sv rsf_input_buffer_fv.sv --top rsf_input_buffer_fv
rows_check: chformal -remove rsf_input_buffer_fv/c:a_* */c:*a_cells_conserved */c:*a_queue_count */c:*a_cells_hold_rows */c:*a_pending_bound
counts_check: chformal -remove rsf_input_buffer_fv/c:a_* rsf_input_buffer_fv/c:a_never_frozen %d */c:*a_rows_held */c:*a_group_rows_held */c:*a_link_free_row */c:*a_cell_not_marker */c:*a_release_held_row */c:*a_free_held_row
prep -top rsf_input_buffer_fv
memory_map
opt -fast

[files]
../rtl/rsf_pkg.sv
../rtl/im/rsf_im_pkg.sv
../rtl/common/rsf_fifo.sv
../rtl/common/rsf_rr_pick.sv
cut/rsf_ram_sp.sv
../rtl/common/rsf_ram_1r1w.sv
../rtl/common/rsf_secded_enc.sv
../rtl/common/rsf_ram_inject.sv
../rtl/common/rsf_counter.sv
../rtl/im/rsf_input_buffer_queue.sv
../rtl/im/rsf_input_buffer_queues.sv
../rtl/im/rsf_input_buffer_write.sv
../rtl/im/rsf_input_buffer_plan_items.sv
../rtl/im/rsf_input_buffer_plan_accept.sv
../rtl/im/rsf_input_buffer_plan.sv
../rtl/im/rsf_input_buffer_banks.sv
../rtl/im/rsf_input_buffer.sv
../rtl/top/rsf_slot_timer.sv
../rtl/pkt/rsf_pkt_hold.sv
rsf_input_buffer_sva.sv
rsf_input_buffer_fv.svh
rsf_input_buffer_fv.sv
