+incdir+../../../rtl/common
tb.sv
