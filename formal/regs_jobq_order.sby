[tasks]
prove
cover
dispatch

[options]
prove: mode prove
prove: depth 6
dispatch: mode prove
dispatch: depth 6
cover: mode cover
cover: depth 40

[engines]
prove: smtbmc yices
cover: smtbmc yices
dispatch: smtbmc yices

[script]
dispatch: read_slang -D READY_RULE -U SYNTHESIS -I rtl -I rtl/common rtl/common/kl_clock_gate.v rtl/common/kl_popcount.v rtl/common/kl_rr_arb.v rtl/common/kl_reset_reg.v stubs/kl_regs_jobq_axil.sv stubs/kl_regs_jobq_ring.sv stubs/kl_regs_jobq_check.sv rtl/kl_regs_jobq_entry.v rtl/kl_regs_jobq_fetch.v rtl/kl_regs_jobq_record.v rtl/kl_regs_jobq.v kl_regs_jobq_fv.sv --top kl_regs_jobq_fv
~dispatch: read_slang -U SYNTHESIS -I rtl -I rtl/common rtl/common/kl_clock_gate.v rtl/common/kl_popcount.v rtl/common/kl_rr_arb.v rtl/common/kl_reset_reg.v stubs/kl_regs_jobq_axil.sv stubs/kl_regs_jobq_ring.sv stubs/kl_regs_jobq_check.sv rtl/kl_regs_jobq_entry.v rtl/kl_regs_jobq_fetch.v rtl/kl_regs_jobq_record.v rtl/kl_regs_jobq.v kl_regs_jobq_fv.sv --top kl_regs_jobq_fv
prep -top kl_regs_jobq_fv
flatten
# the clock gates become enables of their registers on the plain clock
simplemap t:$logic_and t:$logic_or t:$logic_not t:$dlatch
formalff -declockgate
# out-of-range selects give x bits; leave them free rather than fixed
techmap t:$shiftx
setundef -anyseq

[files]
rtl rtl
stubs formal/stubs
formal/kl_regs_jobq_fv.sv
