rtl/common/zf_clock_gate_cell.sv
rtl/common/zf_clock_gate.sv
dv/unit/clock_gate/zf_clock_gate_tb.sv
