export DESIGN_NAME = hbd_div_62_61
export DESIGN_NICKNAME := features_hier_$(DESIGN_NAME)
export VERILOG_TOP_PARAMS = NUM_W 62 DEN_W 61 SH_W 5 Q_W 24
HBD_RTL_TOP = hbd_div

include $(dir $(lastword $(MAKEFILE_LIST)))../../hier_block.mk
