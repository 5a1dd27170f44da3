export DESIGN_NAME = ime_ghash_mul

# One full-width multiply of the MAC core, 128 by 128 bits with 384 ports. Every operand bit
# fans out to 128 AND gates across the array, so the core is kept at 30% to leave routing room.
export CORE_UTILIZATION = 30
include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk
