-Idv/tb
+incdir+rtl/include
dv/tb/hbd_tb_if.sv
dv/tb/hbd_tb_env_pkg.sv
dv/tb/hbd_tb_tests_pkg.sv
dv/tb/tb_top.sv
dv/tb/hbd_tb_dpi.c
dv/model/hbd_ref_block.c
dv/model/hbd_ref_decide.c
dv/model/hbd_ref_dpi.c
dv/model/hbd_ref_ensemble.c
dv/model/hbd_ref_features.c
dv/model/hbd_ref_frame.c
dv/model/hbd_ref_moments.c
dv/model/hbd_ref_records.c
dv/model/hbd_ref_scrub.c
dv/model/hbd_ref_view.c
