[tasks]
prove
cover
layered_cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 60
layered_cover: mode cover
layered_cover: depth 60

[engines]
prove: smtbmc yices
cover: smtbmc yices
layered_cover: smtbmc yices

[script]
prove: read_slang -U SYNTHESIS -I rtl -I rtl/common rtl/common/kl_clock_gate.v rtl/common/kl_popcount.v rtl/kl_iter_ctl_steps.v rtl/kl_iter_ctl_layer.v rtl/kl_iter_ctl.v kl_iter_ctl_fv.sv --top kl_iter_ctl_fv
cover: read_slang -U SYNTHESIS -D KL_FV_FLOODING_COVER -I rtl -I rtl/common rtl/common/kl_clock_gate.v rtl/common/kl_popcount.v rtl/kl_iter_ctl_steps.v rtl/kl_iter_ctl_layer.v rtl/kl_iter_ctl.v kl_iter_ctl_fv.sv --top kl_iter_ctl_fv
layered_cover: read_slang -U SYNTHESIS -D KL_FV_LAYERED_COVER -G MB_LIMIT=2 -G Z_LIMIT=16 -I rtl -I rtl/common rtl/common/kl_clock_gate.v rtl/common/kl_popcount.v rtl/kl_iter_ctl_steps.v rtl/kl_iter_ctl_layer.v rtl/kl_iter_ctl.v kl_iter_ctl_fv.sv --top kl_iter_ctl_fv
prep -top kl_iter_ctl_fv
flatten
# the clock gates become enables of their registers on the plain clock, a
# second pass for the gates that hang under another gate
simplemap t:$logic_and t:$logic_or t:$logic_not t:$dlatch
formalff -declockgate
formalff -declockgate
# out-of-range selects give x bits; leave them free rather than fixed
techmap t:$shiftx
setundef -anyseq

[files]
rtl rtl
formal/kl_iter_ctl_fv.sv
