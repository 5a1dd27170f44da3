export DESIGN_NAME = ime_rekey
# About 1,000 ports on the cells of one job, so the die is sized for the pins
export CORE_UTILIZATION = 30
include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk
