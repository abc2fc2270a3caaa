+incdir+checkers
checkers/kl_regs_jobq_cov.sv
checkers/kl_regs_jobq_ring_cov.sv
checkers/kl_dma_cov.sv
checkers/kl_profile_tbl_cov.sv
checkers/kl_profile_tbl_check_cov.sv
checkers/kl_frontend_cov.sv
checkers/kl_frontend_combine_cov.sv
checkers/kl_iter_ctl_cov.sv
checkers/kl_msgmem_perm_cov.sv
checkers/kl_cnp_cov.sv
checkers/kl_vnp_cov.sv
checkers/kl_output_cov.sv
