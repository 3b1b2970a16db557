# =============================================================================
# pins_off_bottom.tcl : no block pins on the bottom edge
# =============================================================================

# The bottom edge lies behind the macro row of edge_macros.tcl, so a pin
# there could reach the cells only across the macros.
exclude_io_pin_region -region bottom:*
