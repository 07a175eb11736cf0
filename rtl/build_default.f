-f rtl/hbd.f
-GPIXEL_W=16
-GTILE_MAX=512
-GLANES=16
-GTREES=256
-GDEPTH=6
