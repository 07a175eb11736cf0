# hbd_log2 has its one instance here and is synthesized flat into this block.
export DESIGN_NAME = hbd_features_flux_small
export DESIGN_NICKNAME := features_hier_$(DESIGN_NAME)
export VERILOG_TOP_PARAMS = PIXEL_W 12 TILE_MAX 64 LANES 4 TREES 64 DEPTH 4 \
  AGE_W 79 T_TOK 1 T_HIST 3 T_MIN 10 T_LOG 1 T_LADD 7 T_OUT 78 ADD_LAT 3
HBD_RTL_TOP = hbd_features_flux

include $(dir $(lastword $(MAKEFILE_LIST)))../../hier_block.mk
