# Units laid out below their full size, with the parameters of that size in synthesis, layout and
# the equivalence check. The soft buffer is laid out at the small build's size.
PARAMETERS_ks_soft_buffer = NUM_SLOTS=4 NUM_PORTS=2
