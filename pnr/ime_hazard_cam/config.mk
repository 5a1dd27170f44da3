export DESIGN_NAME = ime_hazard_cam

# Reduced to 32 tags (16 read tags), with the tracker's four completion ports. The full CAM of
# 272 tags (128 read, 128 write and 16 RMW) is beyond the layout budget.
export VERILOG_TOP_PARAMS = NUM_TAGS 32 NUM_READ_TAGS 16 TAG_W 5 NUM_CPL 4
include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk
