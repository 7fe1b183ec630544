# Codec round-trip proof, reduced block space with long images
#
# Words 0..3 are each zero, their position plus one, or one of two free 32-bit
# symbols, words 4..23 hold their position plus one, and words 24..31 are
# zero, so sizes 3 and 4 occur. Depth 35 covers the round trip, which must
# finish within 30 cycles of the first beat.

[options]
mode bmc
depth 35
timeout 1800

[engines]
smtbmc bitwuzla

[script]
read_slang --top zf_codec_roundtrip_formal -G REDUCED=1 -G HEAD_WORDS=4 -G FIXED_WORDS=20 rtl/pkg/zf_pkg.sv dv/formal/common/zf_clock_gate_model.sv rtl/codec/zf_compressor.sv rtl/codec/zf_decompressor_rank.sv rtl/codec/zf_decompressor_resolve.sv rtl/codec/zf_decompressor.sv dv/formal/codec/zf_codec_formal_reduce.sv dv/formal/codec/zf_codec_roundtrip_harness.sv dv/formal/codec/zf_codec_roundtrip_checker.sv dv/formal/codec/zf_codec_roundtrip_bind.sv dv/formal/codec/zf_codec_roundtrip_formal.sv
prep -top zf_codec_roundtrip_formal

[files]
rtl rtl
dv/formal/codec dv/formal/codec
dv/formal/common dv/formal/common
