-f rtl/common.f
-f rtl/common_checkers.f
-f dv/macros.f
dv/unit/ram/zf_ram_tb_pkg.sv
dv/unit/ram/zf_ram_probe.sv
dv/unit/ram/zf_ram_probe_bind.sv
dv/unit/ram/zf_ram_sp_lane.sv
dv/unit/ram/zf_ram_1r1w_lane.sv
dv/unit/ram/zf_ram_tb.sv
