-F wide_unit.f
kl_syn_lanes.v
