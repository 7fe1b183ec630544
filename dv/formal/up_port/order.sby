# Upstream port ordering at the proof size and 8 sets, bounded
#
# Two requests are watched, marked freely at their handshakes, and one ID and
# direction has its answers counted. The upstream master and the tag pipeline
# and miss engine sides are free within their interface rules.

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
read_slang --top zf_up_port_order_formal -D ZF_NUM_SETS=8 -D ZF_PROOF_SIZE rtl/pkg/zf_pkg.sv rtl/common/zf_secded_pkg.sv rtl/common/zf_ram_pkg.sv rtl/common/zf_secded_enc.sv rtl/common/zf_secded_dec.sv rtl/common/zf_ram_sp_macro.sv dv/formal/common/zf_ram_rf_macro_model.sv rtl/common/zf_ram_sp.sv rtl/common/zf_ram_1r1w.sv dv/formal/common/zf_clock_gate_model.sv rtl/intf/zf_lookup_if.sv rtl/intf/zf_complete_if.sv rtl/intf/zf_up_miss_if.sv rtl/intf/zf_ctrl_if.sv rtl/intf/zf_maint_if.sv rtl/up_port/zf_up_port_pkg.sv rtl/up_port/zf_up_port_arb.sv rtl/up_port/zf_up_port_table.sv rtl/up_port/zf_up_port_wdata.sv rtl/up_port/zf_up_port_rdata.sv rtl/up_port/zf_up_port.sv dv/formal/up_port/zf_up_port_order_formal.sv
prep -top zf_up_port_order_formal

[files]
rtl rtl
dv/formal/up_port dv/formal/up_port
dv/formal/common dv/formal/common
