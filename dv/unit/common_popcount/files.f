../../../rtl/common/kl_popcount.v
tb.sv
