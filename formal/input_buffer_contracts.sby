[tasks]
write block
owners composed owner_check composed_cells
owners_packet composed owner_check composed_packet
sum composed sum_check composed_cells
sum_packet composed sum_check composed_packet
queues queues_block queues_cells
plan plan_block plan_cells

[options]
write: mode prove
write: depth 3
owner_check: mode prove
owner_check: depth 3
sum_check: mode bmc
sum_check: depth 5
queues_block: mode bmc
queues_block: depth 4
plan_block: mode bmc
plan_block: depth 5

[engines]
~sum_check: smtbmc yices
sum_check: smtbmc bitwuzla

[script]
write: read_slang -D SYNTHESIS rsf_pkg.sv rsf_im_pkg.sv rsf_fifo.sv rsf_input_buffer_write.sv rsf_input_buffer_write_contract.sv rsf_input_buffer_write_fv.sv --top rsf_input_buffer_write_fv
write: chformal -assert2assume */c:u_dut.u_write_contract.*a_takes_*
queues_cells: read_slang -D SYNTHESIS rsf_pkg.sv rsf_im_pkg.sv rsf_fifo.sv rsf_rr_pick.sv rsf_ram_1r1w.sv rsf_input_buffer_queue.sv rsf_input_buffer_queues.sv rsf_slot_timer.sv rsf_input_buffer_queues_contract.sv rsf_input_buffer_queues_fv.sv --top rsf_input_buffer_queues_fv
queues_block: chformal -assert2assume */c:*a_takes_*
plan_cells: read_slang -D SYNTHESIS rsf_pkg.sv rsf_im_pkg.sv rsf_input_buffer_plan_items.sv rsf_input_buffer_plan_accept.sv rsf_input_buffer_plan.sv rsf_slot_timer.sv rsf_input_buffer_plan_contract.sv rsf_input_buffer_plan_fv.sv --top rsf_input_buffer_plan_fv
plan_block: chformal -assert2assume */c:*a_takes_*
composed_cells: read_slang -D SYNTHESIS rsf_pkg.sv rsf_im_pkg.sv rsf_ram_sp.sv rsf_secded_enc.sv rsf_ram_inject.sv rsf_counter.sv rsf_input_buffer_queues.sv rsf_input_buffer_write.sv rsf_input_buffer_plan.sv rsf_input_buffer_banks.sv rsf_input_buffer.sv rsf_slot_timer.sv rsf_input_buffer_write_contract.sv rsf_input_buffer_queues_contract.sv rsf_input_buffer_plan_contract.sv rsf_input_buffer_owners_contract.sv rsf_input_buffer_contracts_fv.sv --top rsf_input_buffer_contracts_fv
composed_packet: read_slang -D SYNTHESIS rsf_pkg.sv rsf_im_pkg.sv rsf_ram_sp.sv rsf_secded_enc.sv rsf_ram_inject.sv rsf_counter.sv rsf_input_buffer_queues.sv rsf_input_buffer_write.sv rsf_input_buffer_plan.sv rsf_input_buffer_banks.sv rsf_input_buffer.sv rsf_slot_timer.sv rsf_input_buffer_write_contract.sv rsf_input_buffer_queues_contract.sv rsf_input_buffer_plan_contract.sv rsf_input_buffer_owners_contract.sv rsf_input_buffer_contracts_fv.sv -G PACKET=1 --top rsf_input_buffer_contracts_fv
composed: chformal -assert2assume */c:*a_gives_*
composed: setundef -undriven -anyseq
owner_check: chformal -assert -remove */c:*a_conservation */c:*a_pending_count
sum_check: chformal -assert2assume */c:*a_one_owner */c:*a_takes_*
write: prep -top rsf_input_buffer_write_fv
composed: prep -top rsf_input_buffer_contracts_fv
queues_block: prep -top rsf_input_buffer_queues_fv
plan_block: prep -top rsf_input_buffer_plan_fv
memory_map
opt -fast

[files]
../rtl/rsf_pkg.sv
../rtl/im/rsf_im_pkg.sv
write: ../rtl/common/rsf_fifo.sv
queues_block: ../rtl/common/rsf_fifo.sv
queues_block: ../rtl/common/rsf_rr_pick.sv
queues_block: ../rtl/common/rsf_ram_1r1w.sv
queues_block: ../rtl/im/rsf_input_buffer_queue.sv
queues_block: ../rtl/im/rsf_input_buffer_queues.sv
queues_block: ../rtl/top/rsf_slot_timer.sv
plan_block: ../rtl/im/rsf_input_buffer_plan_items.sv
plan_block: ../rtl/im/rsf_input_buffer_plan_accept.sv
plan_block: ../rtl/im/rsf_input_buffer_plan.sv
plan_block: ../rtl/top/rsf_slot_timer.sv
write: ../rtl/im/rsf_input_buffer_write.sv
composed: cut/rsf_ram_sp.sv
composed: ../rtl/common/rsf_secded_enc.sv
composed: ../rtl/common/rsf_ram_inject.sv
composed: ../rtl/common/rsf_counter.sv
composed: ../rtl/top/rsf_slot_timer.sv
composed: cut/rsf_input_buffer_write.sv
composed: cut/rsf_input_buffer_queues.sv
composed: cut/rsf_input_buffer_plan.sv
composed: ../rtl/im/rsf_input_buffer_banks.sv
composed: ../rtl/im/rsf_input_buffer.sv
rsf_input_buffer_write_contract.sv
composed: rsf_input_buffer_queues_contract.sv
queues_block: rsf_input_buffer_queues_contract.sv
composed: rsf_input_buffer_plan_contract.sv
plan_block: rsf_input_buffer_plan_contract.sv
composed: rsf_input_buffer_owners_contract.sv
queues_block: rsf_input_buffer_fv.svh
plan_block: rsf_input_buffer_fv.svh
write: rsf_input_buffer_write_fv.sv
queues_block: rsf_input_buffer_queues_fv.sv
plan_block: rsf_input_buffer_plan_fv.sv
composed: rsf_input_buffer_contracts_fv.sv
