rtl/common/rsf_fifo.sv
dv/unit/fifo/tb_fifo.sv
