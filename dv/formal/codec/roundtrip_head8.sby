# Codec round-trip proof, reduced block space
#
# Words 0..7 are each zero, their position plus one, or one of two free 32-bit
# symbols, and words 8..31 are zero, so sizes 0 to 2 and every word type
# occur. The full block space did not close within 15 minutes. Depth 35
# covers the round trip, which must finish within 30 cycles of the first beat.

[options]
mode bmc
depth 35
timeout 1200

[engines]
smtbmc bitwuzla

[script]
read_slang --top zf_codec_roundtrip_formal -G REDUCED=1 -G HEAD_WORDS=8 rtl/pkg/zf_pkg.sv dv/formal/common/zf_clock_gate_model.sv rtl/codec/zf_compressor.sv rtl/codec/zf_decompressor_rank.sv rtl/codec/zf_decompressor_resolve.sv rtl/codec/zf_decompressor.sv dv/formal/codec/zf_codec_formal_reduce.sv dv/formal/codec/zf_codec_roundtrip_harness.sv dv/formal/codec/zf_codec_roundtrip_checker.sv dv/formal/codec/zf_codec_roundtrip_bind.sv dv/formal/codec/zf_codec_roundtrip_formal.sv
prep -top zf_codec_roundtrip_formal

[files]
rtl rtl
dv/formal/codec dv/formal/codec
dv/formal/common dv/formal/common
