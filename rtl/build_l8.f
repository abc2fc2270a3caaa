-F files.f
-GLANES=8
-GEDGES=2048
-GMSG_W=4
