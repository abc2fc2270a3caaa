+incdir+../../../rtl
+incdir+../../../rtl/common
+incdir+../../../rtl/checkers
../../../rtl/common/kl_clock_gate.v
../../../rtl/common/kl_flop_table.v
../../../rtl/kl_lane_tbl.v
../../../rtl/kl_lane_tbl_pair.v
../../../rtl/checkers/kl_lane_tbl_chk.sv
../../../rtl/checkers/kl_lane_tbl_pair_chk.sv
tb_image_source.sv
tb.sv
