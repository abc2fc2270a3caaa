+incdir+checkers
checkers/kl_fifo_chk.sv
checkers/kl_frontend_chk.sv
checkers/kl_frontend_chan_chk.sv
checkers/kl_frontend_rmatch_chk.sv
checkers/kl_msgmem_perm_chk.sv
checkers/kl_output_chk.sv
checkers/kl_profile_tbl_chk.sv
checkers/kl_dma_read_buffer_chk.sv
checkers/kl_ram_dp_chk.sv
checkers/kl_iter_ctl_chk.sv
checkers/kl_lane_tbl_chk.sv
checkers/kl_lane_tbl_pair_chk.sv
checkers/kl_cnp_chk.sv
checkers/kl_vnp_chk.sv
checkers/kl_dma_chk.sv
checkers/kl_dma_fetch_chk.sv
checkers/kl_regs_jobq_chk.sv
checkers/kl_encoder_chk.sv
checkers/kl_cnp_lane_chk.sv
checkers/kl_ram_chk.sv
checkers/kl_ram_1p_chk.sv
checkers/kl_ram_1r1w_chk.sv
checkers/kl_quiet_chk.sv
checkers/kl_top_chk.sv
checkers/kl_lanes_chk.sv
