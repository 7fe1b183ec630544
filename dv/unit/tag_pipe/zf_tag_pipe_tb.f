-f rtl/tag_pipe.f
-f dv/macros.f
rtl/intf/zf_handshake_checker.sv
rtl/intf/zf_lookup_if_checker.sv
rtl/intf/zf_complete_if_checker.sv
rtl/intf/zf_tag_miss_if_checker.sv
rtl/intf/zf_alloc_if_checker.sv
rtl/intf/zf_release_if_checker.sv
rtl/intf/zf_node_if_checker.sv
rtl/intf/zf_repl_if_checker.sv
rtl/intf/zf_recomp_if_checker.sv
rtl/intf/zf_data_port_if_checker.sv
rtl/intf/zf_ctrl_if_checker.sv
dv/unit/tag_pipe/zf_tag_pipe_tb.sv
