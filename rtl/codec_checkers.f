rtl/codec/zf_compressor_checker.sv
rtl/codec/zf_decompressor_checker.sv
rtl/codec/zf_codec_bind.sv
