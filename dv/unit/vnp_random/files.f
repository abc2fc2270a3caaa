+incdir+../../../rtl
+incdir+../../../rtl/common
+incdir+../../../rtl/checkers
../../../rtl/common/kl_clock_gate.v
../../../rtl/common/kl_flop_table.v
../../../rtl/kl_lane_tbl.v
../../../rtl/kl_lane_tbl_pair.v
../../../rtl/kl_vnp_lane.v
../../../rtl/kl_vnp.v
../../../rtl/checkers/kl_lane_tbl_chk.sv
../../../rtl/checkers/kl_lane_tbl_pair_chk.sv
../../../rtl/checkers/kl_vnp_chk.sv
../lane_tbl_banks/tb_image_source.sv
tb.sv
