+incdir+../../../rtl
+incdir+../../../rtl/common
+incdir+../../../rtl/checkers
../../../rtl/common/kl_clock_gate.v
../../../rtl/common/kl_ram_flops.v
../../../rtl/common/kl_ram_1r1w.v
../../../rtl/common/kl_rotate.v
../../../rtl/kl_msgmem_perm.v
../../../rtl/checkers/kl_msgmem_perm_chk.sv
../../../rtl/checkers/kl_ram_chk.sv
../../../rtl/checkers/kl_ram_1r1w_chk.sv
tb.sv
