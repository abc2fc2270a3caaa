-F ../../../rtl/models.f
../../../rtl/common/kl_ram_1p.v
tb.sv
