+incdir+../../../rtl/common
gf_ops.v
tb.sv
