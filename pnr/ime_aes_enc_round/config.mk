export DESIGN_NAME = ime_aes_enc_round

# Round 2 of the write lanes' pipe, four blocks wide with both key schedule steps. About 1,540
# ports, so the die is sized for the pins.
export VERILOG_TOP_PARAMS = LANES 4 ROUND 2 AES256 1
export CORE_UTILIZATION = 30
include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk
