-f rtl/zf_slice_u.f
-f rtl/zf_slice_checkers.f
-f dv/macros.f
