[tasks]
free block real_desc
queue block real_desc
refs block real_desc
plan block real_desc
desc block real_desc
place composed cell_build real_desc
owners composed placement_cut cell_build owner_check real_desc
sum composed placement_cut cell_build sum_check real_desc
owners_packet composed placement_cut packet owner_check
sum_packet composed placement_cut packet sum_check

[options]
free: mode prove
free: depth 4
queue: mode prove
queue: depth 2
refs: mode prove
refs: depth 6
plan: mode prove
plan: depth 4
desc: mode prove
desc: depth 2
place: mode prove
place: depth 8
sum_check: mode prove
sum_check: depth 4
owner_check: mode prove
owner_check: depth 3

[engines]
free: smtbmc yices
queue: smtbmc bitwuzla
refs: smtbmc yices
plan: smtbmc bitwuzla
desc: smtbmc bitwuzla
placement_cut: smtbmc bitwuzla
place: smtbmc yices

[script]
free: read_slang -D SYNTHESIS -G ITEMS=8 -G FIRST=0 rsf_ram_1r1w.sv rsf_output_buffer_free_list.sv rsf_free_list_sva.sv rsf_output_buffer_free_contract.sv rsf_free_list_fv.sv -G CONTRACT=1 --top rsf_free_list_fv
free: chformal -assert2assume */c:u_dut.u_free_contract.*a_takes_*
queue: read_slang -D SYNTHESIS rsf_pkg.sv rsf_ram_1r1w.sv rsf_output_buffer_free_list.sv rsf_output_buffer_queue.sv rsf_output_buffer_queue_sva.sv rsf_free_list_sva.sv rsf_output_buffer_free_contract.sv rsf_output_buffer_queue_contract.sv rsf_output_buffer_queue_fv.sv -G CONTRACT=1 --top rsf_output_buffer_queue_fv
queue: chformal -assert2assume */c:u_dut.u_queue_contract.*a_takes_*
refs: read_slang -D SYNTHESIS rsf_pkg.sv rsf_ram_1r1w.sv rsf_output_buffer_refs.sv rsf_output_buffer_refs_contract.sv rsf_output_buffer_refs_contract_fv.sv --top rsf_output_buffer_refs_contract_fv
refs: chformal -assert2assume */c:u_dut.u_refs_contract.*a_takes_*
plan: read_slang -D SYNTHESIS rsf_pkg.sv rsf_ram_1r1w.sv rsf_secded_enc.sv rsf_secded_dec.sv rsf_output_buffer_desc.sv rsf_output_buffer_desc_plan.sv rsf_output_buffer_read_plan.sv rsf_output_buffer_request_sva.sv rsf_output_buffer_plan_contract.sv rsf_output_buffer_plan_contract_fv.sv --top rsf_output_buffer_plan_contract_fv
plan: chformal -assert2assume */c:u_dut.u_plan_contract.*a_takes_*
desc: read_slang -D SYNTHESIS rsf_pkg.sv rsf_ram_1r1w.sv rsf_secded_enc.sv rsf_secded_dec.sv rsf_output_buffer_read_plan.sv rsf_output_buffer_desc.sv rsf_output_buffer_desc_plan.sv rsf_output_buffer_request_sva.sv rsf_output_buffer_plan_contract.sv rsf_output_buffer_desc_contract.sv rsf_output_buffer_desc_contract_fv.sv --top rsf_output_buffer_desc_contract_fv
desc: chformal -assert2assume */c:*a_takes_head_kept */c:*a_takes_kept_parity */c:u_desc.u_desc_contract.*a_takes_fresh_copy */c:*a_takes_phase */c:*a_takes_first_cycle
cell_build: read_slang -D SYNTHESIS rsf_pkg.sv rsf_ram_1r1w.sv rsf_counter.sv rsf_reg_window.sv rsf_ram_sp.sv rsf_output_buffer_link.sv rsf_output_buffer_free_list.sv rsf_output_buffer_queue.sv rsf_output_buffer_place.sv rsf_output_buffer_read_plan.sv rsf_output_buffer_occupancy.sv rsf_output_buffer_refs.sv rsf_output_buffer_order.sv rsf_secded_enc.sv rsf_secded_dec.sv rsf_output_buffer_desc.sv rsf_output_buffer_desc_plan.sv rsf_ram_inject.sv rsf_output_buffer_inject.sv rsf_output_buffer_regs.sv rsf_output_buffer_tx.sv rsf_output_buffer_input.sv rsf_output_buffer_events.sv rsf_output_buffer_write_rows.sv rsf_output_buffer.sv rsf_slot_timer.sv rsf_output_buffer_free_contract.sv rsf_output_buffer_queue_contract.sv rsf_output_buffer_refs_contract.sv rsf_output_buffer_plan_contract.sv rsf_output_buffer_desc_contract.sv rsf_output_buffer_write_contract.sv rsf_output_buffer_conservation_sva.sv rsf_output_buffer_fv.sv -G CONTRACT=1 --top rsf_output_buffer_fv
packet: read_slang -D SYNTHESIS rsf_pkg.sv rsf_ram_1r1w.sv rsf_counter.sv rsf_reg_window.sv rsf_ram_sp.sv rsf_output_buffer_link.sv rsf_output_buffer_free_list.sv rsf_output_buffer_queue.sv rsf_output_buffer_place.sv rsf_output_buffer_read_plan.sv rsf_output_buffer_occupancy.sv rsf_output_buffer_refs.sv rsf_output_buffer_order.sv rsf_secded_enc.sv rsf_secded_dec.sv rsf_output_buffer_desc.sv rsf_output_buffer_desc_plan.sv rsf_ram_inject.sv rsf_output_buffer_inject.sv rsf_output_buffer_regs.sv rsf_output_buffer_tx.sv rsf_output_buffer_input.sv rsf_output_buffer_events.sv rsf_output_buffer_write_rows.sv rsf_output_buffer.sv rsf_slot_timer.sv rsf_output_buffer_free_contract.sv rsf_output_buffer_queue_contract.sv rsf_output_buffer_refs_contract.sv rsf_output_buffer_plan_contract.sv rsf_output_buffer_desc_contract.sv rsf_output_buffer_write_contract.sv rsf_output_buffer_conservation_sva.sv rsf_output_buffer_fv.sv -G PACKET=1 -G CONTRACT=1 --top rsf_output_buffer_fv
place: chformal -assert2assume */c:*a_gives_* */c:u_dut.u_write_contract.* %d
place: chformal -assert -remove */c:*a_takes_* */c:*a_one_owner */c:*a_conservation */c:*a_extra_copies
placement_cut: chformal -assert2assume */c:*a_gives_*
packet: chformal -assert2assume */c:*a_takes_reassembly_*
sum_check: chformal -remove */c:*a_extra_copies
owner_check: chformal -remove */c:*a_conservation
composed: setundef -undriven -anyseq
free: prep -top rsf_free_list_fv
queue: prep -top rsf_output_buffer_queue_fv
refs: prep -top rsf_output_buffer_refs_contract_fv
plan: prep -top rsf_output_buffer_plan_contract_fv
desc: prep -top rsf_output_buffer_desc_contract_fv
composed: prep -top rsf_output_buffer_fv
memory_map
opt -fast

[files]
../rtl/rsf_pkg.sv
../rtl/common/rsf_ram_1r1w.sv
../rtl/common/rsf_counter.sv
../rtl/common/rsf_reg_window.sv
cut/rsf_ram_sp.sv
cut/rsf_output_buffer_link.sv
composed: cut/rsf_output_buffer_free_list.sv
composed: cut/rsf_output_buffer_queue.sv
placement_cut: cut/rsf_output_buffer_place.sv
place: ../rtl/om/rsf_output_buffer_place.sv
composed: cut/rsf_output_buffer_read_plan.sv
composed: cut/rsf_output_buffer_refs.sv
block: ../rtl/om/rsf_output_buffer_free_list.sv
block: ../rtl/om/rsf_output_buffer_queue.sv
block: ../rtl/om/rsf_output_buffer_read_plan.sv
block: ../rtl/om/rsf_output_buffer_refs.sv
../rtl/om/rsf_output_buffer_occupancy.sv
../rtl/om/rsf_output_buffer_order.sv
../rtl/common/rsf_secded_enc.sv
../rtl/common/rsf_secded_dec.sv
real_desc: ../rtl/om/rsf_output_buffer_desc.sv
real_desc: ../rtl/om/rsf_output_buffer_desc_plan.sv
packet: cut/rsf_output_buffer_desc.sv
packet: cut/rsf_output_buffer_desc_plan.sv
../rtl/common/rsf_ram_inject.sv
../rtl/om/rsf_output_buffer_inject.sv
../rtl/om/rsf_output_buffer_regs.sv
cut/rsf_output_buffer_tx.sv
../rtl/om/rsf_output_buffer_input.sv
../rtl/om/rsf_output_buffer_events.sv
../rtl/om/rsf_output_buffer_write_rows.sv
../rtl/om/rsf_output_buffer.sv
../rtl/top/rsf_slot_timer.sv
rsf_free_list_sva.sv
rsf_output_buffer_queue_sva.sv
rsf_output_buffer_request_sva.sv
rsf_output_buffer_free_contract.sv
rsf_output_buffer_queue_contract.sv
rsf_output_buffer_refs_contract.sv
rsf_output_buffer_plan_contract.sv
rsf_output_buffer_desc_contract.sv
rsf_output_buffer_write_contract.sv
rsf_output_buffer_conservation_sva.sv
rsf_free_list_fv.sv
rsf_output_buffer_queue_fv.sv
rsf_output_buffer_refs_contract_fv.sv
rsf_output_buffer_plan_contract_fv.sv
rsf_output_buffer_desc_contract_fv.sv
rsf_output_buffer_fv.sv
