-f rtl/data_array.f
-f rtl/common_checkers.f
-f dv/macros.f
rtl/intf/zf_handshake_checker.sv
rtl/intf/zf_data_port_if_checker.sv
rtl/intf/zf_fence_if_checker.sv
rtl/intf/zf_ctrl_if_checker.sv
dv/unit/data_array/zf_data_array_tb_pkg.sv
dv/unit/data_array/zf_data_array_tb_probe.sv
dv/unit/data_array/zf_data_array_tb_binds.sv
dv/unit/data_array/zf_data_array_tb.sv
