# =============================================================================
# fastroute_pins.tcl : global routing with Metal2 and Metal3 derated
# =============================================================================

# Pin access of dense logic takes much of Metal2 and Metal3, which the
# platform's 5 % derating leaves to the global router. Its plan then crowds
# both layers and the detailed router spends hours on Metal2 spacing and
# shorts, so these blocks reserve more of them and move wire up.
set_global_routing_layer_adjustment Metal2 0.50
set_global_routing_layer_adjustment Metal3 0.30
set_global_routing_layer_adjustment Metal4-Metal5 0.10

set_routing_layers -signal $::env(MIN_ROUTING_LAYER)-$::env(MAX_ROUTING_LAYER)
