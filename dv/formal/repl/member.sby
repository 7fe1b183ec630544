# Replacement pool membership at the proof size and 8 sets, bounded
#
# One tag ID is watched, chosen freely. The tag pipeline is a model of the
# tag store that keeps the interface rules, and the allocator, recompression
# and pause are free. With bmc3, step 7 took about 70 s and step 8 was still
# open after 7 minutes, so the proof stops at depth 8.

[tasks]
proof
covers

[options]
proof: mode bmc
covers: mode cover
proof: depth 8
covers: depth 8
timeout 3000

[engines]
proof: abc bmc3
covers: smtbmc bitwuzla

[script]
read_slang --top zf_repl_member_formal -D ZF_NUM_SETS=8 -D ZF_PROOF_SIZE rtl/pkg/zf_pkg.sv rtl/common/zf_secded_pkg.sv rtl/common/zf_ram_pkg.sv rtl/common/zf_secded_enc.sv rtl/common/zf_secded_dec.sv rtl/common/zf_ram_sp_macro.sv rtl/common/zf_ram_rf_macro.sv rtl/common/zf_ram_sp.sv rtl/common/zf_ram_1r1w.sv dv/formal/common/zf_clock_gate_model.sv rtl/intf/zf_repl_if.sv rtl/intf/zf_reclaim_if.sv rtl/intf/zf_offer_if.sv rtl/intf/zf_ctrl_if.sv rtl/repl/zf_repl_pkg.sv rtl/repl/zf_repl_ram_group.sv rtl/repl/zf_repl_lists.sv rtl/repl/zf_repl_search.sv rtl/repl/zf_repl_pending.sv rtl/repl/zf_repl_tags.sv rtl/repl/zf_repl_seq.sv rtl/repl/zf_repl.sv dv/formal/repl/zf_repl_member_formal.sv
prep -top zf_repl_member_formal

[files]
rtl rtl
dv/formal/repl dv/formal/repl
dv/formal/common dv/formal/common
