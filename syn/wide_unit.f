-F ../rtl/files.f
-GLANES=16
-GEDGES=6144
-GMSG_W=6
-GGF_M_MAX=6
