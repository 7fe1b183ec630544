# Free stack ownership proofs by induction
#
# One row is watched, chosen freely, and pops and pushes are free within the
# allocator's rules. The watched row must sit in exactly one place at every
# cycle: the flop cache, the stack RAM below its depth, the row being read
# back, the rows not yet handed out, or the holder outside. 32 rows is a data
# bank and 16 rows a link bank at 8 sets. The cover task shows that spills
# to the stack RAM and read-backs stay reachable under the assumptions.

[tasks]
rows32
rows16
covers16 rows16

[options]
~covers16: mode prove
~covers16: depth 4
covers16: mode cover
covers16: depth 30
timeout 1200

[engines]
smtbmc yices

[script]
rows32: read_slang --top zf_alloc_stack_formal -D ZF_NUM_SETS=8 -G ROWS=32 rtl/pkg/zf_pkg.sv rtl/common/zf_secded_pkg.sv rtl/common/zf_ram_pkg.sv rtl/common/zf_secded_enc.sv rtl/common/zf_secded_dec.sv rtl/common/zf_ram_sp_macro.sv rtl/common/zf_ram_sp.sv dv/formal/common/zf_clock_gate_model.sv rtl/alloc/zf_alloc_stack.sv dv/formal/alloc/zf_alloc_stack_places.sv dv/formal/alloc/zf_alloc_stack_facts.sv dv/formal/alloc/zf_alloc_stack_formal.sv
rows16: read_slang --top zf_alloc_stack_formal -D ZF_NUM_SETS=8 -G ROWS=16 rtl/pkg/zf_pkg.sv rtl/common/zf_secded_pkg.sv rtl/common/zf_ram_pkg.sv rtl/common/zf_secded_enc.sv rtl/common/zf_secded_dec.sv rtl/common/zf_ram_sp_macro.sv rtl/common/zf_ram_sp.sv dv/formal/common/zf_clock_gate_model.sv rtl/alloc/zf_alloc_stack.sv dv/formal/alloc/zf_alloc_stack_places.sv dv/formal/alloc/zf_alloc_stack_facts.sv dv/formal/alloc/zf_alloc_stack_formal.sv
prep -top zf_alloc_stack_formal

[files]
rtl rtl
dv/formal/alloc dv/formal/alloc
dv/formal/common dv/formal/common
