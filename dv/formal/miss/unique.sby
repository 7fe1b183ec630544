# Miss engine block uniqueness at the proof size and 8 sets
#
# One block is watched, chosen freely. The tag side is free but for the rule
# that the proof rests on (see the harness), and every other side is free.
# The induction closes at depth 4 with the match-stage facts of the harness.

[tasks]
prove
covers

[options]
prove: mode prove
prove: depth 4
covers: mode cover
covers: depth 10
timeout 1800

[engines]
smtbmc yices

[script]
read_slang --top zf_miss_unique_formal -D ZF_NUM_SETS=8 -D ZF_PROOF_SIZE rtl/pkg/zf_pkg.sv rtl/common/zf_secded_pkg.sv rtl/common/zf_ram_pkg.sv rtl/common/zf_secded_enc.sv rtl/common/zf_secded_dec.sv rtl/common/zf_ram_sp_macro.sv rtl/common/zf_ram_rf_macro.sv rtl/common/zf_ram_sp.sv rtl/common/zf_ram_1r1w.sv dv/formal/common/zf_clock_gate_model.sv rtl/codec/zf_compressor.sv rtl/codec/zf_decompressor_rank.sv rtl/codec/zf_decompressor_resolve.sv rtl/codec/zf_decompressor.sv rtl/intf/zf_tag_miss_if.sv rtl/intf/zf_up_miss_if.sv rtl/intf/zf_alloc_if.sv rtl/intf/zf_data_port_if.sv rtl/intf/zf_xfer_if.sv rtl/intf/zf_ctrl_if.sv rtl/miss/zf_miss_cam.sv rtl/miss/zf_miss_mshr.sv rtl/miss/zf_miss_walk.sv rtl/miss/zf_miss_finish.sv rtl/miss/zf_miss_install.sv rtl/miss/zf_miss_fill.sv rtl/miss/zf_miss_wb_codec.sv rtl/miss/zf_miss_wb.sv rtl/miss/zf_miss.sv dv/formal/miss/zf_miss_unique_formal.sv
prep -top zf_miss_unique_formal

[files]
rtl rtl
dv/formal/miss dv/formal/miss
dv/formal/common dv/formal/common
