-f rtl/miss.f
-f dv/macros.f
rtl/intf/zf_handshake_checker.sv
rtl/intf/zf_tag_miss_if_checker.sv
rtl/intf/zf_up_miss_if_checker.sv
rtl/intf/zf_alloc_if_checker.sv
rtl/intf/zf_data_port_if_checker.sv
rtl/intf/zf_xfer_if_checker.sv
rtl/intf/zf_ctrl_if_checker.sv
dv/unit/miss/zf_miss_lint_top.sv
