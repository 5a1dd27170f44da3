export DESIGN_NAME = ime_regulator
# About 2,150 ports on 500 um2 of cells, so the die is sized for the pins
export CORE_UTILIZATION = 12
include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk
