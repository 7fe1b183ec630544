-f rtl/common.f
rtl/intf/zf_alloc_if.sv
rtl/intf/zf_release_if.sv
rtl/intf/zf_node_if.sv
rtl/intf/zf_fence_if.sv
rtl/intf/zf_reclaim_if.sv
rtl/intf/zf_ctrl_if.sv
rtl/alloc/zf_alloc_stack.sv
rtl/alloc/zf_alloc_fence.sv
rtl/alloc/zf_alloc_segs.sv
rtl/alloc/zf_alloc_nodes.sv
rtl/alloc/zf_alloc_resv.sv
rtl/alloc/zf_alloc_errlog.sv
rtl/alloc/zf_alloc.sv
rtl/alloc/zf_alloc_checker.sv
rtl/alloc/zf_alloc_stack_checker.sv
rtl/alloc/zf_alloc_binds.sv
