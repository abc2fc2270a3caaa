+incdir+../../../rtl
+incdir+../../../rtl/common
+incdir+../../../rtl/checkers
../../../rtl/common/kl_fifo.v
../../../rtl/kl_output.v
../../../rtl/checkers/kl_fifo_chk.sv
../../../rtl/checkers/kl_output_chk.sv
tb.sv
