-f rtl/alloc.f
-f rtl/common_checkers.f
-f dv/macros.f
rtl/intf/zf_handshake_checker.sv
rtl/intf/zf_alloc_if_checker.sv
rtl/intf/zf_release_if_checker.sv
rtl/intf/zf_node_if_checker.sv
rtl/intf/zf_fence_if_checker.sv
rtl/intf/zf_reclaim_if_checker.sv
rtl/intf/zf_ctrl_if_checker.sv
dv/unit/alloc/zf_alloc_tb.sv
