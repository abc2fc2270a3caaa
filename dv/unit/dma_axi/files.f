+incdir+../../../rtl
+incdir+../../../rtl/common
+incdir+../../../rtl/checkers
../../../rtl/common/kl_fifo.v
../../../rtl/common/kl_reset_reg.v
../../../rtl/kl_dma_split.v
../../../rtl/common/kl_rr_arb.v
../../../rtl/kl_dma.v
../../../rtl/checkers/kl_dma_chk.sv
../../../rtl/checkers/kl_fifo_chk.sv
tb.sv
