+incdir+../../../rtl
+incdir+../../../rtl/common
+incdir+../../../rtl/checkers
../../../rtl/common/kl_clock_gate.v
../../../rtl/common/kl_popcount.v
../../../rtl/common/kl_rr_arb.v
../../../rtl/common/kl_reset_reg.v
../../../rtl/kl_regs_jobq_axil.v
../../../rtl/kl_regs_jobq_ring.v
../../../rtl/kl_regs_jobq_check.v
../../../rtl/kl_regs_jobq_entry.v
../../../rtl/kl_regs_jobq_fetch.v
../../../rtl/kl_regs_jobq_record.v
../../../rtl/kl_regs_jobq.v
../../../rtl/checkers/kl_regs_jobq_chk.sv
tb.sv
