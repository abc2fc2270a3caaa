-F ../../../rtl/models.f
../../../rtl/common/kl_clock_gate.v
../../../rtl/common/kl_ram_flops.v
../../../rtl/common/kl_ram_1r1w.v
tb.sv
