-f rtl/ctrl.f
dv/unit/ctrl/zf_ctrl_tb.sv
