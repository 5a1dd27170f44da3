export DESIGN_NAME = ime_key_unit

# About 1,240 ports on about 1,300 um2 of cells, so the die is sized for the pins. The pins
# are kept 0.36 um apart on M4 at the sides and on M5 and M7 at the top and bottom, which
# leaves about 1,500 slots, so they cover every edge instead of crowding next to the cells.
# M6 is left free because the power straps end on it at the sides. Detailed route memory
# grows with the die area, so the die is no larger than the pins need.
export CORE_UTILIZATION =
export DIE_AREA = 0 0 100 100
export CORE_AREA = 3 3 97 97
export IO_PLACER_H = M4
export IO_PLACER_V = M5 M7
export PLACE_PINS_ARGS = -min_distance 0.36
export PLACE_DENSITY = 0.30
include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk
