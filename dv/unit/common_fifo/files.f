+incdir+../../../rtl/common
../../../rtl/common/kl_fifo.v
../../../rtl/checkers/kl_fifo_chk.sv
tb.sv
