-f rtl/common.f
rtl/intf/zf_handshake_checker.sv
rtl/repl/zf_repl_ram_group.sv
rtl/repl/zf_repl.sv
rtl/repl/zf_repl_checker.sv
rtl/repl/zf_repl_binds.sv
