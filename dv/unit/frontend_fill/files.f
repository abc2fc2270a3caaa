+incdir+../../../rtl
+incdir+../../../rtl/common
+incdir+../../../rtl/checkers
../../../rtl/common/kl_clock_gate.v
../../../rtl/common/kl_ram_flops.v
../../../rtl/common/kl_ram_1r1w.v
../../../rtl/common/kl_fifo.v
../../../rtl/models/fakeregfile_128x64.v
../../../rtl/models/fakeregfile_64x64.v
../../../rtl/models/fakeregfile_32x46.v
../../../rtl/kl_dma_read_buffer.v
../../../rtl/kl_dma_fetch.v
../../../rtl/kl_frontend_table.v
../../../rtl/kl_frontend_chmem.v
../../../rtl/kl_frontend_chan.v
../../../rtl/kl_frontend_rmatch.v
../../../rtl/kl_frontend_combine.v
../../../rtl/kl_frontend.v
../../../rtl/checkers/kl_frontend_chk.sv
../../../rtl/checkers/kl_frontend_chan_chk.sv
../../../rtl/checkers/kl_frontend_rmatch_chk.sv
../../../rtl/checkers/kl_fifo_chk.sv
../../../rtl/checkers/kl_dma_fetch_chk.sv
../../../rtl/checkers/kl_dma_read_buffer_chk.sv
../../../rtl/checkers/kl_ram_chk.sv
../../../rtl/checkers/kl_ram_1r1w_chk.sv
tb.sv
