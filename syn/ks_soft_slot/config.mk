include $(dir $(lastword $(MAKEFILE_LIST)))../config.mk

export SDC_FILE = $(CURDIR)/syn/ks_soft_slot.sdc

# Every port of the slot slice is on the top edge, which faces the write channel and the read
# trees in the parent. The die is set from three columns of two macros with channels of 36 um and
# 24 um above the macros for the port buffers and the turns into the channels.
export MACRO_PLACEMENT_TCL = $(CURDIR)/syn/ks_soft_slot/macros.tcl
export IO_CONSTRAINTS = $(CURDIR)/syn/pins_top.tcl
export DIE_AREA = 0 0 212.814 208.17
export CORE_AREA = 1.026 1.08 211.788 207.09
export CORE_UTILIZATION =
