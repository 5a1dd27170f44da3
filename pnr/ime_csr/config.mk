export DESIGN_NAME = ime_csr
include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk
