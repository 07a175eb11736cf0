-f rtl/hbd.f
-GPIXEL_W=16
-GTILE_MAX=1024
-GLANES=4
-GTREES=512
-GDEPTH=8
