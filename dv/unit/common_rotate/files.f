../../../rtl/common/kl_rotate.v
tb.sv
