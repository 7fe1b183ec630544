-f dv/unit/miss/zf_miss_lint.f
+incdir+dv/unit/miss
dv/unit/miss/zf_miss_tb.sv
dv/unit/miss/zf_miss_mshr_profile.sv
dv/unit/miss/zf_miss_wb_profile.sv
dv/unit/miss/zf_miss_profile_binds.sv
