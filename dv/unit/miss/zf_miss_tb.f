-f dv/unit/miss/zf_miss_lint.f
+incdir+dv/unit/miss
dv/unit/miss/zf_miss_tb.sv
