-f rtl/common.f
rtl/intf/zf_lookup_if.sv
rtl/intf/zf_complete_if.sv
rtl/intf/zf_up_miss_if.sv
rtl/intf/zf_ctrl_if.sv
rtl/intf/zf_maint_if.sv
rtl/up_port/zf_up_port_pkg.sv
rtl/up_port/zf_up_port_arb.sv
rtl/up_port/zf_up_port_table.sv
rtl/up_port/zf_up_port_wdata.sv
rtl/up_port/zf_up_port_rdata.sv
rtl/up_port/zf_up_port.sv
rtl/up_port/zf_up_port_checker.sv
rtl/up_port/zf_up_port_binds.sv
