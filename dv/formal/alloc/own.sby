# Allocator segment ownership proof at the proof size and 8 sets, bounded
#
# One segment is watched, chosen freely. Every client, the fence read counts,
# reclaim and control are free within the interface rules. The watched
# segment must sit in exactly one place at every cycle: its bank's free
# stack, the staging ring, a grant register, the release fence or a holder
# outside the allocator, and every bank's segments must add up. The fence and
# staging ring are cut to four entries. Depth 7 covers the reset and a full
# round trip of a segment from its stack through a grant, a release and the
# fence back to the stack, which the cover task reaches. At the proof size
# neither a 3-deep induction nor PDR decided within 12 and 29 minutes, so
# the facts of the fence, ring and reservations stay as assertions.

[tasks]
proof
covers

[options]
proof: mode bmc
covers: mode cover
depth 7
timeout 3000

[engines]
smtbmc yices

[script]
read_slang --top zf_alloc_own_formal -G FENCE_DEPTH=4 -G STAGE_DEPTH=4 -D ZF_NUM_SETS=8 -D ZF_PROOF_SIZE rtl/pkg/zf_pkg.sv rtl/common/zf_secded_pkg.sv rtl/common/zf_ram_pkg.sv rtl/common/zf_secded_enc.sv rtl/common/zf_secded_dec.sv rtl/common/zf_ram_sp_macro.sv rtl/common/zf_ram_sp.sv dv/formal/common/zf_clock_gate_model.sv rtl/intf/zf_alloc_if.sv rtl/intf/zf_release_if.sv rtl/intf/zf_node_if.sv rtl/intf/zf_fence_if.sv rtl/intf/zf_reclaim_if.sv rtl/intf/zf_ctrl_if.sv rtl/alloc/zf_alloc_stack.sv rtl/alloc/zf_alloc_fence.sv rtl/alloc/zf_alloc_segs.sv rtl/alloc/zf_alloc_nodes.sv rtl/alloc/zf_alloc_resv.sv rtl/alloc/zf_alloc_errlog.sv rtl/alloc/zf_alloc.sv dv/formal/alloc/zf_alloc_stack_places.sv dv/formal/alloc/zf_alloc_stack_facts.sv dv/formal/alloc/zf_alloc_own_formal.sv
prep -top zf_alloc_own_formal

[files]
rtl rtl
dv/formal/alloc dv/formal/alloc
dv/formal/common dv/formal/common
