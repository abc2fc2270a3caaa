../../../rtl/common/kl_clock_gate.v
tb.sv
