export DESIGN_NAME = ime_key_store
# Room around the 16 RAM macros for their halos and pin access
export CORE_UTILIZATION = 45
include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk
