+incdir+../../../rtl/checkers
../../../rtl/common/kl_clock_gate.v
../../../rtl/common/kl_ram_dp.v
../../../rtl/checkers/kl_ram_dp_chk.sv
../../../rtl/checkers/kl_ram_chk.sv
tb.sv
