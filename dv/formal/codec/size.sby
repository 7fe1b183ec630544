# Codec size proof, full block space
#
# Every 1024-bit block is free. Depth 20 reaches the compressor result, which
# must arrive within 15 cycles of the first beat, so the size checks hold for
# every block. The round-trip checks are covered only as far as depth 20 goes.

[options]
mode bmc
depth 20
timeout 900

[engines]
smtbmc bitwuzla

[script]
read_slang --top zf_codec_roundtrip_formal  rtl/pkg/zf_pkg.sv dv/formal/common/zf_clock_gate_model.sv rtl/codec/zf_compressor.sv rtl/codec/zf_decompressor_rank.sv rtl/codec/zf_decompressor_resolve.sv rtl/codec/zf_decompressor.sv dv/formal/codec/zf_codec_formal_reduce.sv dv/formal/codec/zf_codec_roundtrip_harness.sv dv/formal/codec/zf_codec_roundtrip_checker.sv dv/formal/codec/zf_codec_roundtrip_bind.sv dv/formal/codec/zf_codec_roundtrip_formal.sv
prep -top zf_codec_roundtrip_formal

[files]
rtl rtl
dv/formal/codec dv/formal/codec
dv/formal/common dv/formal/common
