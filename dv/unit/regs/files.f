rtl/rsf_pkg.sv
rtl/top/rsf_slot_timer.sv
rtl/top/rsf_regs.sv
rtl/top/rsf_fault_manager.sv
dv/unit/regs/regs_stub.sv
dv/unit/regs/regs_harness.sv
dv/unit/regs/tb_regs.sv
