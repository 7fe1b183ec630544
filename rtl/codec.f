rtl/pkg/zf_pkg.sv
rtl/common/zf_clock_gate_cell.sv
rtl/common/zf_clock_gate.sv
rtl/codec/zf_compressor.sv
rtl/codec/zf_decompressor_rank.sv
rtl/codec/zf_decompressor_resolve.sv
rtl/codec/zf_decompressor.sv
