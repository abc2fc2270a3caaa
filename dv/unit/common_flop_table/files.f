../../../rtl/common/kl_clock_gate.v
../../../rtl/common/kl_flop_table.v
tb.sv
