+incdir+dv/unit/regs
rtl/rsf_pkg.sv
rtl/top/rsf_slot_timer.sv
rtl/top/rsf_regs.sv
rtl/top/rsf_module_restart.sv
rtl/top/rsf_fault_link_rate.sv
rtl/top/rsf_fault_manager.sv
rtl/common/rsf_counter.sv
rtl/top/rsf_fault_inject.sv
rtl/top/rsf_link_inject.sv
dv/unit/regs/regs_stub.sv
dv/unit/regs/regs_harness.sv
dv/unit/regs/tb_regs.sv
