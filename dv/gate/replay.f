tb_replay.sv
