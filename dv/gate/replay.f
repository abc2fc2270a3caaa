+incdir+.
tb_replay.sv
