# =============================================================================
# pins_apart.tcl : block pins two routing tracks apart
# =============================================================================

# With the common spacing of one track, the wide clock wire at the i_clk pin
# of axil left Metal2 spacing violations against the pins on either side.
# The block has few pins, so it spaces them all by two tracks. The pin
# placer reads its arguments after this script has run.
set ::env(PLACE_PINS_ARGS) "-min_distance 2 -min_distance_in_tracks"
