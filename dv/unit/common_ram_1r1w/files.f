-F ../../../rtl/models.f
../../../rtl/common/kl_ram_1r1w.v
tb.sv
