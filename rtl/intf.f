rtl/pkg/zf_pkg.sv
rtl/intf/zf_lookup_if.sv
rtl/intf/zf_complete_if.sv
rtl/intf/zf_up_miss_if.sv
rtl/intf/zf_tag_miss_if.sv
rtl/intf/zf_alloc_if.sv
rtl/intf/zf_release_if.sv
rtl/intf/zf_node_if.sv
rtl/intf/zf_fence_if.sv
rtl/intf/zf_reclaim_if.sv
rtl/intf/zf_repl_if.sv
rtl/intf/zf_offer_if.sv
rtl/intf/zf_recomp_if.sv
rtl/intf/zf_comp_if.sv
rtl/intf/zf_data_port_if.sv
rtl/intf/zf_xfer_if.sv
rtl/intf/zf_ctrl_if.sv
rtl/intf/zf_maint_if.sv
rtl/intf/zf_handshake_checker.sv
rtl/intf/zf_lookup_if_checker.sv
rtl/intf/zf_complete_if_checker.sv
rtl/intf/zf_up_miss_if_checker.sv
rtl/intf/zf_tag_miss_if_checker.sv
rtl/intf/zf_alloc_if_checker.sv
rtl/intf/zf_release_if_checker.sv
rtl/intf/zf_node_if_checker.sv
rtl/intf/zf_fence_if_checker.sv
rtl/intf/zf_reclaim_if_checker.sv
rtl/intf/zf_repl_if_checker.sv
rtl/intf/zf_offer_if_checker.sv
rtl/intf/zf_recomp_if_checker.sv
rtl/intf/zf_comp_if_checker.sv
rtl/intf/zf_data_port_if_checker.sv
rtl/intf/zf_xfer_if_checker.sv
rtl/intf/zf_ctrl_if_checker.sv
rtl/intf/zf_maint_if_checker.sv
