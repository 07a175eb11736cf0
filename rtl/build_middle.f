-f rtl/hbd.f
-GPIXEL_W=14
-GTILE_MAX=256
-GLANES=8
-GTREES=128
-GDEPTH=5
