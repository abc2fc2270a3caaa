+incdir+../../../rtl
../../../rtl/kl_encoder_pack.v
tb.sv
