[tasks]
write block
plan plan_block
plan_packet plan_block
owners composed
owners_packet composed
real real_build
real_packet real_build

[options]
write: mode prove
write: depth 3
plan_block: mode prove
plan_block: depth 8
composed: mode prove
composed: depth 3
real_build: mode bmc
real_build: depth 8

[engines]
smtbmc yices

[script]
write: read_slang -D SYNTHESIS rsf_pkg.sv rsf_im_pkg.sv rsf_fifo.sv rsf_input_buffer_write.sv rsf_input_buffer_write_contract.sv rsf_input_buffer_write_fv.sv --top rsf_input_buffer_write_fv
write: chformal -assert2assume */c:u_dut.u_write_contract.*a_takes_*
plan: read_slang -D SYNTHESIS rsf_pkg.sv rsf_im_pkg.sv rsf_input_buffer_plan_items.sv rsf_input_buffer_plan_accept.sv rsf_input_buffer_plan.sv rsf_slot_timer.sv rsf_input_buffer_plan_contract.sv rsf_input_buffer_plan_contract_fv.sv --top rsf_input_buffer_plan_contract_fv
plan_packet: read_slang -D SYNTHESIS rsf_pkg.sv rsf_im_pkg.sv rsf_input_buffer_plan_items.sv rsf_input_buffer_plan_accept.sv rsf_input_buffer_plan.sv rsf_slot_timer.sv rsf_input_buffer_plan_contract.sv rsf_input_buffer_plan_contract_fv.sv -G PACKET=1 --top rsf_input_buffer_plan_contract_fv
plan_block: chformal -assert2assume */c:u_dut.u_plan_contract.*a_takes_*
owners: read_slang -D SYNTHESIS rsf_pkg.sv rsf_im_pkg.sv rsf_ram_sp.sv rsf_secded_enc.sv rsf_ram_inject.sv rsf_counter.sv rsf_input_buffer_queues.sv rsf_input_buffer_write.sv rsf_input_buffer_plan.sv rsf_input_buffer_banks.sv rsf_input_buffer.sv rsf_slot_timer.sv rsf_input_buffer_write_contract.sv rsf_input_buffer_queues_contract.sv rsf_input_buffer_plan_contract.sv rsf_input_buffer_owners_contract.sv rsf_input_buffer_contracts_fv.sv --top rsf_input_buffer_contracts_fv
owners_packet: read_slang -D SYNTHESIS rsf_pkg.sv rsf_im_pkg.sv rsf_ram_sp.sv rsf_secded_enc.sv rsf_ram_inject.sv rsf_counter.sv rsf_input_buffer_queues.sv rsf_input_buffer_write.sv rsf_input_buffer_plan.sv rsf_input_buffer_banks.sv rsf_input_buffer.sv rsf_slot_timer.sv rsf_input_buffer_write_contract.sv rsf_input_buffer_queues_contract.sv rsf_input_buffer_plan_contract.sv rsf_input_buffer_owners_contract.sv rsf_input_buffer_contracts_fv.sv -G PACKET=1 --top rsf_input_buffer_contracts_fv
composed: chformal -assert2assume */c:*a_gives_*
composed: setundef -undriven -anyseq
real: read_slang -D SYNTHESIS rsf_pkg.sv rsf_im_pkg.sv rsf_fifo.sv rsf_rr_pick.sv rsf_ram_sp.sv rsf_ram_1r1w.sv rsf_secded_enc.sv rsf_ram_inject.sv rsf_counter.sv rsf_input_buffer_queue.sv rsf_pkt_hold.sv rsf_input_buffer_queues.sv rsf_input_buffer_write.sv rsf_input_buffer_plan_items.sv rsf_input_buffer_plan_accept.sv rsf_input_buffer_plan.sv rsf_input_buffer_banks.sv rsf_input_buffer.sv rsf_slot_timer.sv rsf_input_buffer_sva.sv rsf_input_buffer_write_contract.sv rsf_input_buffer_queues_contract.sv rsf_input_buffer_plan_contract.sv rsf_input_buffer_owners_contract.sv rsf_input_buffer_fv.sv --top rsf_input_buffer_fv
real_packet: read_slang -D SYNTHESIS rsf_pkg.sv rsf_im_pkg.sv rsf_fifo.sv rsf_rr_pick.sv rsf_ram_sp.sv rsf_ram_1r1w.sv rsf_secded_enc.sv rsf_ram_inject.sv rsf_counter.sv rsf_input_buffer_queue.sv rsf_pkt_hold.sv rsf_input_buffer_queues.sv rsf_input_buffer_write.sv rsf_input_buffer_plan_items.sv rsf_input_buffer_plan_accept.sv rsf_input_buffer_plan.sv rsf_input_buffer_banks.sv rsf_input_buffer.sv rsf_slot_timer.sv rsf_input_buffer_sva.sv rsf_input_buffer_write_contract.sv rsf_input_buffer_queues_contract.sv rsf_input_buffer_plan_contract.sv rsf_input_buffer_owners_contract.sv rsf_input_buffer_fv.sv -G PACKET=1 --top rsf_input_buffer_fv
real_build: chformal -assert -remove */c:* */c:*_contract.* %d
write: prep -top rsf_input_buffer_write_fv
plan_block: prep -top rsf_input_buffer_plan_contract_fv
composed: prep -top rsf_input_buffer_contracts_fv
real_build: prep -top rsf_input_buffer_fv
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
../rtl/top/rsf_slot_timer.sv
../rtl/pkt/rsf_pkt_hold.sv
../rtl/im/rsf_input_buffer_queue.sv
~composed: ../rtl/im/rsf_input_buffer_write.sv
~composed: ../rtl/im/rsf_input_buffer_queues.sv
~composed: ../rtl/im/rsf_input_buffer_plan.sv
composed: cut/rsf_input_buffer_write.sv
composed: cut/rsf_input_buffer_queues.sv
composed: cut/rsf_input_buffer_plan.sv
../rtl/im/rsf_input_buffer_plan_items.sv
../rtl/im/rsf_input_buffer_plan_accept.sv
../rtl/im/rsf_input_buffer_banks.sv
../rtl/im/rsf_input_buffer.sv
rsf_input_buffer_sva.sv
rsf_input_buffer_write_contract.sv
rsf_input_buffer_queues_contract.sv
rsf_input_buffer_plan_contract.sv
rsf_input_buffer_owners_contract.sv
rsf_input_buffer_fv.sv
rsf_input_buffer_write_fv.sv
rsf_input_buffer_contracts_fv.sv
rsf_input_buffer_plan_contract_fv.sv
