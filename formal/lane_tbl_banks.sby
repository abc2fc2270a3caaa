[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 40

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -U SYNTHESIS -I rtl -I rtl/common rtl/common/kl_popcount.v rtl/common/kl_clock_gate.v stubs/kl_flop_table.sv rtl/kl_iter_ctl_steps.v rtl/kl_iter_ctl_layer.v rtl/kl_iter_ctl.v rtl/kl_lane_tbl_pair.v rtl/kl_lane_tbl.v kl_lane_tbl_fv.sv --top kl_lane_tbl_fv
prep -top kl_lane_tbl_fv
flatten
# the clock gates of kl_iter_ctl_steps become enables of their registers on
# the plain clock, a second pass for the gates that hang under another gate
simplemap t:$logic_and t:$logic_or t:$logic_not t:$dlatch
formalff -declockgate
formalff -declockgate
# out-of-range selects give x bits; leave them free rather than fixed
techmap t:$shiftx
setundef -anyseq

[files]
rtl rtl
stubs formal/stubs
formal/kl_lane_tbl_fv.sv
