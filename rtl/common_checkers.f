rtl/common/zf_ram_sp_checker.sv
rtl/common/zf_ram_1r1w_checker.sv
rtl/common/zf_common_bind.sv
