source [file join [file dirname [info script]] pdn.tcl]

# The slices fill two rows across the die, where the M5 straps stop and the M6 straps only run
# along, so the margins, the rows and the channel were each cut off from one another. Straps on
# M7 join them across the rows.
add_pdn_stripe -grid {core} -layer {M7} -width {0.288} -spacing {0.096} -pitch {10.8} -offset {2.0}
add_pdn_connect -grid {core} -layers {M6 M7}
