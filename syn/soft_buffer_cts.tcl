# The soft buffer's clock tree stage repairs setup to 100 ps over, so that the paths into the slices
# keep a margin for the routed wires; the floorplan's repair keeps the common margin of 0. The
# margin is set here, before the stage's repair, because the flow's variable would hold for both.
set ::env(SETUP_SLACK_MARGIN) 100
