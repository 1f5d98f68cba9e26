include $(dir $(lastword $(MAKEFILE_LIST)))../config.mk

# The slice's register files stand in four columns, the outer two turned to face inward, so
# that two standard-cell regions of about 62 um each face two pin edges. The die fits four
# slices to a half row of the core. Every port is on the top edge, which faces the spine.
export SDC_FILE = $(CURDIR)/syn/ks_dec_slice.sdc
export MACRO_PLACEMENT_TCL = $(CURDIR)/syn/dec_slice_floorplan.tcl
export DIE_AREA = 0 0 160 310
export CORE_AREA = 1.026 1.08 158.922 308.88
export CORE_UTILIZATION =
export IO_CONSTRAINTS = $(CURDIR)/syn/pins_top.tcl

# The port inputs are captured about 480 ps down the slice's clock tree at WC, with only the
# minimum input delay ahead of them. Hold repair after global routing left one such path
# (i_aligned[54] into q_r[54]) 1.4 ps over, and the routed wires took it to 8.2 ps short at WC.
# Hold repair therefore aims 20 ps over at both corners, about twice that shift.
export HOLD_SLACK_MARGIN = 20
