[tasks]
d2 prove
d4 prove
d16 prove
d4_cover cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 20

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
d2: read_slang -G DEPTH=2 -I rtl/common rtl/common/kl_fifo.v kl_fifo_fv.sv --top kl_fifo_fv
d4: read_slang -G DEPTH=4 -I rtl/common rtl/common/kl_fifo.v kl_fifo_fv.sv --top kl_fifo_fv
d4_cover: read_slang -G DEPTH=4 -I rtl/common rtl/common/kl_fifo.v kl_fifo_fv.sv --top kl_fifo_fv
d16: read_slang -G DEPTH=16 -I rtl/common rtl/common/kl_fifo.v kl_fifo_fv.sv --top kl_fifo_fv
prep -top kl_fifo_fv
flatten
# out-of-range selects give x bits; leave them free rather than fixed
techmap t:$shiftx
setundef -anyseq

[files]
rtl rtl
formal/kl_fifo_fv.sv
