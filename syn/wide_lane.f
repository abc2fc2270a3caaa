-F ../rtl/files.f
-GMSG_W=6
-GGF_M_MAX=6
