# Tag write-stage step proof at 8 sets
#
# The write stage is combinational, so one step with every input free covers
# every pass. The set's row and chain are free but for the invariants, which
# are assumed before the pass and asserted after it.

[options]
mode bmc
depth 1
timeout 1800

[engines]
smtbmc yices

[script]
read_slang --top zf_tag_write_formal -D ZF_NUM_SETS=8 rtl/pkg/zf_pkg.sv rtl/tag_pipe/zf_tag_pipe_pkg.sv rtl/tag_pipe/zf_tag_pipe_write.sv dv/formal/tag_pipe/zf_tag_write_formal.sv
prep -top zf_tag_write_formal

[files]
rtl rtl
dv/formal/tag_pipe dv/formal/tag_pipe
