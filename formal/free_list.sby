[tasks]
rows
pages

[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
rows: read_slang -D SYNTHESIS -G ITEMS=8 -G FIRST=0 rsf_ram_1r1w.sv rsf_output_buffer_free_list.sv rsf_free_list_sva.sv rsf_free_list_fv.sv --top rsf_free_list_fv
pages: read_slang -D SYNTHESIS -G ITEMS=8 -G FIRST=2 rsf_ram_1r1w.sv rsf_output_buffer_free_list.sv rsf_free_list_sva.sv rsf_free_list_fv.sv --top rsf_free_list_fv
prep -top rsf_free_list_fv

[files]
../rtl/common/rsf_ram_1r1w.sv
../rtl/om/rsf_output_buffer_free_list.sv
rsf_free_list_sva.sv
rsf_free_list_fv.sv
