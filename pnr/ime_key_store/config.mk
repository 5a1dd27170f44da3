export DESIGN_NAME = ime_key_store

# The macro placer pushes the RAMs against the core edge, where the port buffers then find no
# row between a macro's halo and the pins. The die is set by hand and the RAMs are fenced 16 um
# inside the core, so the ring stays free for the port buffers.
export CORE_UTILIZATION =
export DIE_AREA = 0 0 280 280
export CORE_AREA = 2 2 278 278
export RTLMP_FENCE_LX = 18
export RTLMP_FENCE_LY = 18
export RTLMP_FENCE_UX = 262
export RTLMP_FENCE_UY = 262
include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk
