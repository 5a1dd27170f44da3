export DESIGN_NAME = ime_key_unit
include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk
