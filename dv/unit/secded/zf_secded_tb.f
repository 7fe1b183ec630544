-f rtl/common.f
dv/unit/secded/zf_secded_lane.sv
dv/unit/secded/zf_secded_tb.sv
