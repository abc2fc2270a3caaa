+incdir+../../../rtl/common
+incdir+../../../rtl/checkers
-F ../../../rtl/models.f
../../../rtl/common/kl_clock_gate.v
../../../rtl/common/kl_ram_flops.v
../../../rtl/common/kl_ram_1r1w.v
../../../rtl/checkers/kl_ram_chk.sv
../../../rtl/checkers/kl_ram_1r1w_chk.sv
tb.sv
