export DESIGN_NAME = ime_hazard_cam

# Reduced to 16 tags (8 read tags), with the tracker's four completion ports. The full CAM of
# 272 tags (128 read, 128 write and 16 RMW) is beyond the layout budget, and the 32-tag run
# ran out of memory in detailed route.
export VERILOG_TOP_PARAMS = NUM_TAGS 16 NUM_READ_TAGS 8 TAG_W 4 NUM_CPL 4
include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk
