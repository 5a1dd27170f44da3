export DESIGN_NAME = ime_key_unit
# The ports, about 1,000 of them, and their wires set the size rather than the cells
export CORE_UTILIZATION = 25
export PLACE_DENSITY = 0.50
include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk
