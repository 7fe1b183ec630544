-f rtl/repl.f
-f dv/macros.f
rtl/intf/zf_repl_if_checker.sv
rtl/intf/zf_reclaim_if_checker.sv
rtl/intf/zf_offer_if_checker.sv
rtl/intf/zf_ctrl_if_checker.sv
dv/unit/repl/zf_repl_lint_top.sv
