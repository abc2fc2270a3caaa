-F files.f
-GLANES=32
-GEDGES=12288
-GMSG_W=6
