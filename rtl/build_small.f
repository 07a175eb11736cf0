-f rtl/hbd.f
-GPIXEL_W=12
-GTILE_MAX=64
-GLANES=4
-GTREES=64
-GDEPTH=4
