rtl/pkg/zf_pkg.sv
rtl/common/zf_secded_pkg.sv
rtl/common/zf_ram_pkg.sv
rtl/common/zf_secded_enc.sv
rtl/common/zf_secded_dec.sv
rtl/common/zf_ram_sp_macro.sv
rtl/common/zf_ram_rf_macro.sv
rtl/common/zf_ram_sp.sv
rtl/common/zf_ram_1r1w.sv
rtl/common/zf_clock_gate_cell.sv
rtl/common/zf_clock_gate.sv
