[tasks]
prove
cover
reset

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 24
reset: mode prove
reset: depth 4

[engines]
prove: smtbmc yices
cover: smtbmc bitwuzla
reset: smtbmc yices

[script]
reset: read_slang -D RESET_QUIET -I rtl -I rtl/common rtl/common/kl_fifo.v rtl/common/kl_rr_arb.v rtl/common/kl_reset_reg.v rtl/kl_dma_split.v rtl/kl_dma.v kl_dma_fv.sv --top kl_dma_fv
~reset: read_slang -I rtl -I rtl/common rtl/common/kl_fifo.v rtl/common/kl_rr_arb.v rtl/common/kl_reset_reg.v rtl/kl_dma_split.v rtl/kl_dma.v kl_dma_fv.sv --top kl_dma_fv
prep -top kl_dma_fv
flatten
# out-of-range selects give x bits; leave them free rather than fixed
techmap t:$shiftx
setundef -anyseq

[files]
rtl rtl
formal/kl_dma_fv.sv
