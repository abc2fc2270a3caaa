+incdir+.
+incdir+common
common/kl_clock_gate.v
common/kl_ram_flops.v
common/kl_ram_1p.v
common/kl_ram_1r1w.v
common/kl_ram_dp.v
common/kl_flop_table.v
common/kl_fifo.v
common/kl_rotate.v
common/kl_popcount.v
common/kl_rr_arb.v
common/kl_reset_reg.v
kl_regs_jobq.v
kl_regs_jobq_axil.v
kl_regs_jobq_check.v
kl_regs_jobq_entry.v
kl_regs_jobq_fetch.v
kl_regs_jobq_record.v
kl_regs_jobq_ring.v
kl_dma.v
kl_dma_split.v
kl_dma_fetch.v
kl_dma_read_buffer.v
kl_profile_tbl.v
kl_profile_tbl_bcast.v
kl_profile_tbl_check.v
kl_profile_tbl_lists.v
kl_frontend.v
kl_frontend_chan.v
kl_frontend_chmem.v
kl_frontend_combine.v
kl_frontend_rmatch.v
kl_frontend_table.v
kl_encoder.v
kl_encoder_pack.v
kl_encoder_solve.v
kl_encoder_synd.v
kl_encoder_unpack.v
kl_encoder_walk.v
kl_output.v
kl_lane_tbl.v
kl_lane_tbl_pair.v
kl_msgmem_perm.v
kl_cnp.v
kl_cnp_lane.v
kl_vnp.v
kl_vnp_lane.v
kl_iter_ctl.v
kl_iter_ctl_steps.v
kl_iter_ctl_layer.v
kl_top.v
