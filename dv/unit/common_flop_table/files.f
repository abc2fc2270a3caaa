../../../rtl/common/kl_flop_table.v
tb.sv
