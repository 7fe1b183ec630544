-f rtl/common.f
rtl/intf/zf_handshake_checker.sv
rtl/intf/zf_repl_if.sv
rtl/intf/zf_reclaim_if.sv
rtl/intf/zf_offer_if.sv
rtl/intf/zf_ctrl_if.sv
rtl/repl/zf_repl_pkg.sv
rtl/repl/zf_repl_ram_group.sv
rtl/repl/zf_repl_lists.sv
rtl/repl/zf_repl_search.sv
rtl/repl/zf_repl_pending.sv
rtl/repl/zf_repl_tags.sv
rtl/repl/zf_repl_seq.sv
rtl/repl/zf_repl.sv
rtl/repl/zf_repl_checker.sv
rtl/repl/zf_repl_lists_checker.sv
rtl/repl/zf_repl_ram_group_checker.sv
rtl/repl/zf_repl_tags_checker.sv
rtl/repl/zf_repl_binds.sv
