-f rtl/intf.f
rtl/common/zf_clock_gate_cell.sv
rtl/common/zf_clock_gate.sv
rtl/ctrl/zf_ctrl_pkg.sv
rtl/ctrl/zf_ctrl_apb.sv
rtl/ctrl/zf_ctrl_regs.sv
rtl/ctrl/zf_ctrl_irq.sv
rtl/ctrl/zf_ctrl_counters.sv
rtl/ctrl/zf_ctrl_errlog.sv
rtl/ctrl/zf_ctrl_seq.sv
rtl/ctrl/zf_ctrl_maint.sv
rtl/ctrl/zf_ctrl.sv
rtl/ctrl/zf_ctrl_checker.sv
rtl/ctrl/zf_ctrl_maint_checker.sv
rtl/ctrl/zf_ctrl_binds.sv
