[tasks]
rows
reuse

[options]
rows: mode bmc
reuse: mode cover
rows: depth 13
reuse: depth 18

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS rsf_pkg.sv rsf_ram_1r1w.sv rsf_ram_sp.sv rsf_output_buffer_link.sv rsf_output_buffer_free_list.sv rsf_output_buffer_queue.sv rsf_output_buffer_place.sv rsf_output_buffer_tx.sv rsf_output_buffer.sv rsf_slot_timer.sv rsf_output_buffer_sva.sv rsf_free_list_sva.sv rsf_output_buffer_fv.sv --top rsf_output_buffer_fv
prep -top rsf_output_buffer_fv
memory_map
opt -fast

[files]
../rtl/rsf_pkg.sv
../rtl/common/rsf_ram_1r1w.sv
cut/rsf_ram_sp.sv
cut/rsf_output_buffer_link.sv
../rtl/om/rsf_output_buffer_free_list.sv
../rtl/om/rsf_output_buffer_queue.sv
../rtl/om/rsf_output_buffer_place.sv
cut/rsf_output_buffer_tx.sv
../rtl/om/rsf_output_buffer.sv
../rtl/top/rsf_slot_timer.sv
rsf_output_buffer_sva.sv
rsf_free_list_sva.sv
rsf_output_buffer_fv.sv
