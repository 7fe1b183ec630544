# Tag write-stage step proofs at the proof size and 8 sets
#
# The search and write stages are combinational, so one step with every input
# free covers every pass. The set's row and chain are free but for the
# invariants, which are assumed before the pass and asserted after it. Each task proves one
# group of properties, the split tasks prove one property over a part of the
# passes each, and the last task shows that the passes they rest on stay
# reachable under the assumptions. The one-tag tasks watch one tag and the
# segment task one segment, each chosen freely.

[tasks]
chain
one_tag
node_moves
nodes_kept
miss_absent
one_tag_install
one_tag_other
miss_walked
miss_not_walked
segments
covers

[options]
~covers: mode bmc
covers: mode cover
depth 1
timeout 1800

[engines]
smtbmc yices

[script]
chain: read_slang --top zf_tag_write_formal -D ZF_NUM_SETS=8 -D ZF_PROOF_SIZE -G CHECK=1 rtl/pkg/zf_pkg.sv rtl/tag_pipe/zf_tag_pipe_pkg.sv rtl/tag_pipe/zf_tag_pipe_search.sv rtl/tag_pipe/zf_tag_pipe_write.sv dv/formal/tag_pipe/zf_tag_write_formal.sv
one_tag: read_slang --top zf_tag_write_formal -D ZF_NUM_SETS=8 -D ZF_PROOF_SIZE -G CHECK=2 rtl/pkg/zf_pkg.sv rtl/tag_pipe/zf_tag_pipe_pkg.sv rtl/tag_pipe/zf_tag_pipe_search.sv rtl/tag_pipe/zf_tag_pipe_write.sv dv/formal/tag_pipe/zf_tag_write_formal.sv
node_moves: read_slang --top zf_tag_write_formal -D ZF_NUM_SETS=8 -D ZF_PROOF_SIZE -G CHECK=3 rtl/pkg/zf_pkg.sv rtl/tag_pipe/zf_tag_pipe_pkg.sv rtl/tag_pipe/zf_tag_pipe_search.sv rtl/tag_pipe/zf_tag_pipe_write.sv dv/formal/tag_pipe/zf_tag_write_formal.sv
nodes_kept: read_slang --top zf_tag_write_formal -D ZF_NUM_SETS=8 -D ZF_PROOF_SIZE -G CHECK=4 rtl/pkg/zf_pkg.sv rtl/tag_pipe/zf_tag_pipe_pkg.sv rtl/tag_pipe/zf_tag_pipe_search.sv rtl/tag_pipe/zf_tag_pipe_write.sv dv/formal/tag_pipe/zf_tag_write_formal.sv
miss_absent: read_slang --top zf_tag_write_formal -D ZF_NUM_SETS=8 -D ZF_PROOF_SIZE -G CHECK=5 rtl/pkg/zf_pkg.sv rtl/tag_pipe/zf_tag_pipe_pkg.sv rtl/tag_pipe/zf_tag_pipe_search.sv rtl/tag_pipe/zf_tag_pipe_write.sv dv/formal/tag_pipe/zf_tag_write_formal.sv
one_tag_install: read_slang --top zf_tag_write_formal -D ZF_NUM_SETS=8 -D ZF_PROOF_SIZE -G CHECK=2 -G SPLIT=1 -G WATCH=1 -G KIND=1 rtl/pkg/zf_pkg.sv rtl/tag_pipe/zf_tag_pipe_pkg.sv rtl/tag_pipe/zf_tag_pipe_search.sv rtl/tag_pipe/zf_tag_pipe_write.sv dv/formal/tag_pipe/zf_tag_write_formal.sv
one_tag_other: read_slang --top zf_tag_write_formal -D ZF_NUM_SETS=8 -D ZF_PROOF_SIZE -G CHECK=2 -G SPLIT=2 -G WATCH=1 rtl/pkg/zf_pkg.sv rtl/tag_pipe/zf_tag_pipe_pkg.sv rtl/tag_pipe/zf_tag_pipe_search.sv rtl/tag_pipe/zf_tag_pipe_write.sv dv/formal/tag_pipe/zf_tag_write_formal.sv
miss_walked: read_slang --top zf_tag_write_formal -D ZF_NUM_SETS=8 -D ZF_PROOF_SIZE -G CHECK=5 -G SPLIT=3 rtl/pkg/zf_pkg.sv rtl/tag_pipe/zf_tag_pipe_pkg.sv rtl/tag_pipe/zf_tag_pipe_search.sv rtl/tag_pipe/zf_tag_pipe_write.sv dv/formal/tag_pipe/zf_tag_write_formal.sv
miss_not_walked: read_slang --top zf_tag_write_formal -D ZF_NUM_SETS=8 -D ZF_PROOF_SIZE -G CHECK=5 -G SPLIT=4 rtl/pkg/zf_pkg.sv rtl/tag_pipe/zf_tag_pipe_pkg.sv rtl/tag_pipe/zf_tag_pipe_search.sv rtl/tag_pipe/zf_tag_pipe_write.sv dv/formal/tag_pipe/zf_tag_write_formal.sv
segments: read_slang --top zf_tag_write_formal -D ZF_NUM_SETS=8 -D ZF_PROOF_SIZE -G CHECK=7 rtl/pkg/zf_pkg.sv rtl/tag_pipe/zf_tag_pipe_pkg.sv rtl/tag_pipe/zf_tag_pipe_search.sv rtl/tag_pipe/zf_tag_pipe_write.sv dv/formal/tag_pipe/zf_tag_write_formal.sv
covers: read_slang --top zf_tag_write_formal -D ZF_NUM_SETS=8 -D ZF_PROOF_SIZE -G CHECK=6 rtl/pkg/zf_pkg.sv rtl/tag_pipe/zf_tag_pipe_pkg.sv rtl/tag_pipe/zf_tag_pipe_search.sv rtl/tag_pipe/zf_tag_pipe_write.sv dv/formal/tag_pipe/zf_tag_write_formal.sv
prep -top zf_tag_write_formal

[files]
rtl rtl
dv/formal/tag_pipe dv/formal/tag_pipe
