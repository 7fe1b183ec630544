-f rtl/common.f
-f rtl/common_checkers.f
-f dv/macros.f
dv/unit/ram/zf_ram_shapes.sv
