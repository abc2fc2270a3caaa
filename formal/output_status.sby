[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 30

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -I rtl -I rtl/common rtl/common/kl_fifo.v rtl/kl_output.v kl_output_fv.sv --top kl_output_fv
prep -top kl_output_fv
flatten
# out-of-range selects give x bits; leave them free rather than fixed
techmap t:$shiftx
setundef -anyseq

[files]
rtl rtl
formal/kl_output_fv.sv
