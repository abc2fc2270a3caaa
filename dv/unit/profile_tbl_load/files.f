+incdir+../../../rtl
+incdir+../../../rtl/common
+incdir+.
+incdir+../../../rtl/checkers
-F ../../../rtl/models.f
../../../rtl/common/kl_clock_gate.v
../../../rtl/common/kl_fifo.v
../../../rtl/common/kl_ram_flops.v
../../../rtl/common/kl_ram_1p.v
../../../rtl/common/kl_ram_1r1w.v
../../../rtl/kl_profile_tbl_bcast.v
../../../rtl/kl_profile_tbl_lists.v
../../../rtl/kl_dma_read_buffer.v
../../../rtl/kl_profile_tbl_check.v
../../../rtl/kl_profile_tbl.v
../../../rtl/checkers/kl_fifo_chk.sv
../../../rtl/checkers/kl_profile_tbl_chk.sv
../../../rtl/checkers/kl_dma_read_buffer_chk.sv
../../../rtl/checkers/kl_ram_chk.sv
../../../rtl/checkers/kl_ram_1p_chk.sv
../../../rtl/checkers/kl_ram_1r1w_chk.sv
tb.sv
