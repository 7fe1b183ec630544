# Link-node ownership proof at the proof size and 8 sets, by induction
#
# One node is watched, chosen freely, and requests, grants and frees are free
# within the interface rules. The watched node must sit in exactly one place
# at every cycle: its bank's free stack, the grant register or the holder
# outside.

[options]
mode prove
depth 4
timeout 1800

[engines]
smtbmc yices

[script]
read_slang --top zf_alloc_nodes_formal -D ZF_NUM_SETS=8 -D ZF_PROOF_SIZE rtl/pkg/zf_pkg.sv rtl/common/zf_secded_pkg.sv rtl/common/zf_ram_pkg.sv rtl/common/zf_secded_enc.sv rtl/common/zf_secded_dec.sv rtl/common/zf_ram_sp_macro.sv rtl/common/zf_ram_sp.sv dv/formal/common/zf_clock_gate_model.sv rtl/alloc/zf_alloc_stack.sv rtl/alloc/zf_alloc_nodes.sv dv/formal/alloc/zf_alloc_stack_places.sv dv/formal/alloc/zf_alloc_stack_facts.sv dv/formal/alloc/zf_alloc_nodes_formal.sv
prep -top zf_alloc_nodes_formal

[files]
rtl rtl
dv/formal/alloc dv/formal/alloc
dv/formal/common dv/formal/common
