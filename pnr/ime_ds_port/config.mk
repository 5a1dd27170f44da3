export DESIGN_NAME = ime_ds_port
# About 2,600 ports, so the die is sized for the pins
export CORE_UTILIZATION = 30
include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk
