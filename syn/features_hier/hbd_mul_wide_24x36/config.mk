export DESIGN_NAME = hbd_mul_wide_24x36
export DESIGN_NICKNAME := features_hier_$(DESIGN_NAME)
export VERILOG_TOP_PARAMS = A_W 24 B_W 36
HBD_RTL_TOP = hbd_mul_wide

include $(dir $(lastword $(MAKEFILE_LIST)))../../hier_block.mk
