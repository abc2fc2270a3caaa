+incdir+../../../rtl/common
+incdir+../../../rtl/checkers
../../../rtl/common/kl_fifo.v
../../../rtl/checkers/kl_fifo_chk.sv
tb.sv
