-f rtl/up_port.f
-f dv/macros.f
rtl/intf/zf_handshake_checker.sv
rtl/intf/zf_lookup_if_checker.sv
rtl/intf/zf_complete_if_checker.sv
rtl/intf/zf_up_miss_if_checker.sv
rtl/intf/zf_ctrl_if_checker.sv
rtl/intf/zf_maint_if_checker.sv
dv/unit/up_port/zf_up_port_lint_top.sv
