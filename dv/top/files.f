--timescale 1ns/1ps
dv/top/tb_rsf_fabric.vlt
+incdir+dv/top
-f rtl/rsf_fabric.f
rtl/om/rsf_output_buffer_desc.sv
rtl/om/rsf_output_buffer_desc_plan.sv
-f formal/rsf_output_buffer_contracts.f
-f formal/rsf_input_buffer_contracts.f
dv/top/rsf_tb_common_pkg.sv
dv/top/rsf_tb_pkg.sv
dv/top/tb_rsf_fabric.sv
dv/model/rsf_arb_model.c
dv/model/rsf_arb_model_check.c
dv/model/rsf_tb_model.c
dv/model/rsf_tb_regs.c
dv/model/rsf_tb_common.c
