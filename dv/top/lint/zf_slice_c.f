-f rtl/zf_slice_c.f
-f rtl/zf_slice_checkers.f
-f dv/macros.f
