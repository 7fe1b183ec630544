+define+ZF_VARIANT=1
-f rtl/mem_store.f
-f dv/macros.f
rtl/intf/zf_handshake_checker.sv
rtl/intf/zf_xfer_if_checker.sv
rtl/intf/zf_ctrl_if_checker.sv
rtl/intf/zf_maint_if_checker.sv
dv/unit/mem_store/zf_mem_store_lint_top.sv
