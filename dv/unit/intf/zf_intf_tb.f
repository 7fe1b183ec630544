-f rtl/intf.f
dv/unit/intf/zf_intf_tb_pkg.sv
dv/unit/intf/zf_tb_source.sv
dv/unit/intf/zf_tb_sink.sv
dv/unit/intf/zf_intf_tb.sv
