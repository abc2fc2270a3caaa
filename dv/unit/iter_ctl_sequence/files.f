+incdir+../../../rtl
+incdir+../../../rtl/common
+incdir+../../../rtl/checkers
../../../rtl/common/kl_clock_gate.v
../../../rtl/common/kl_popcount.v
../../../rtl/kl_iter_ctl_steps.v
../../../rtl/kl_iter_ctl_layer.v
../../../rtl/kl_iter_ctl.v
../../../rtl/checkers/kl_iter_ctl_chk.sv
tb.sv
