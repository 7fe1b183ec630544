# Allocator ownership proof at 8 sets
#
# One segment and one link node are watched, each chosen freely. Every client,
# the fence read counts, reclaim and control are free within the interface
# rules. The watched segment must sit in exactly one place at every cycle: its
# bank's free stack, the staging ring, a grant register, the release fence or
# a holder outside the allocator. The watched node likewise: its bank's free
# stack, the grant register or a holder outside.

[options]
mode prove
depth 3
timeout 3000

[engines]
smtbmc yices

[script]
read_slang --top zf_alloc_own_formal -G FENCE_DEPTH=4 -G STAGE_DEPTH=4 -D ZF_NUM_SETS=8 rtl/pkg/zf_pkg.sv rtl/common/zf_secded_pkg.sv rtl/common/zf_ram_pkg.sv rtl/common/zf_secded_enc.sv rtl/common/zf_secded_dec.sv rtl/common/zf_ram_sp_macro.sv rtl/common/zf_ram_sp.sv rtl/intf/zf_alloc_if.sv rtl/intf/zf_node_if.sv rtl/intf/zf_fence_if.sv rtl/intf/zf_reclaim_if.sv rtl/intf/zf_ctrl_if.sv rtl/alloc/zf_alloc_stack.sv rtl/alloc/zf_alloc_fence.sv rtl/alloc/zf_alloc_segs.sv rtl/alloc/zf_alloc_nodes.sv rtl/alloc/zf_alloc_resv.sv rtl/alloc/zf_alloc_errlog.sv rtl/alloc/zf_alloc.sv dv/formal/alloc/zf_alloc_stack_places.sv dv/formal/alloc/zf_alloc_stack_facts.sv dv/formal/alloc/zf_alloc_own_formal.sv
prep -top zf_alloc_own_formal

[files]
rtl rtl
dv/formal/alloc dv/formal/alloc
