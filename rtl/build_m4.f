-F files.f
-GLANES=16
-GEDGES=2048
-GMSG_W=4
