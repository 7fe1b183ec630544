rtl/pkg/zf_pkg.sv
rtl/codec/zf_compressor.sv
rtl/codec/zf_decompressor_rank.sv
rtl/codec/zf_decompressor_resolve.sv
rtl/codec/zf_decompressor.sv
