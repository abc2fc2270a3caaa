+incdir+.
tb_reset_x.sv
