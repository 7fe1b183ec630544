+define+ZF_VARIANT=1
-f rtl/zf_slice_c.f
