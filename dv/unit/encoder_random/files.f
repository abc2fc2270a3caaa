+incdir+../../../rtl
+incdir+../../../rtl/common
+incdir+../profile_tbl_load
+incdir+../../../rtl/checkers
-F ../../../rtl/models.f
../../../rtl/common/kl_clock_gate.v
../../../rtl/common/kl_fifo.v
../../../rtl/common/kl_ram_flops.v
../../../rtl/common/kl_ram_1r1w.v
../../../rtl/common/kl_rotate.v
../../../rtl/kl_dma_read_buffer.v
../../../rtl/kl_dma_fetch.v
../../../rtl/kl_encoder_unpack.v
../../../rtl/kl_encoder_walk.v
../../../rtl/kl_encoder_pack.v
../../../rtl/kl_encoder_solve.v
../../../rtl/kl_encoder_synd.v
../../../rtl/kl_encoder.v
../../../rtl/checkers/kl_fifo_chk.sv
../../../rtl/checkers/kl_dma_fetch_chk.sv
../../../rtl/checkers/kl_dma_read_buffer_chk.sv
../../../rtl/checkers/kl_encoder_chk.sv
../../../rtl/checkers/kl_ram_chk.sv
../../../rtl/checkers/kl_ram_1r1w_chk.sv
tb.sv
