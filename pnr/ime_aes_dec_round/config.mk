export DESIGN_NAME = ime_aes_dec_round

# Round 2 of the read pipe, a whole line with both key schedule steps. About 2,820 ports, so
# the die is sized for the pins.
export VERILOG_TOP_PARAMS = ROUND 2
export CORE_UTILIZATION = 30
include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk
