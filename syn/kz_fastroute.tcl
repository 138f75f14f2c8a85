# =============================================================================
# kz_fastroute.tcl : global routing layers and capacity
# =============================================================================

# Metal2 carries the pin access of every cell, and with the platform's 5 %
# reduction global routing left nine tenths of the wire on Metal2 and Metal3,
# where the detailed router then failed to fit it. The lower layers are
# reduced further, so the upper two carry their share.
set_global_routing_layer_adjustment $::env(MIN_ROUTING_LAYER)-$::env(MAX_ROUTING_LAYER) 0.05
set_global_routing_layer_adjustment Metal2 0.60
set_global_routing_layer_adjustment Metal3 0.40

set_routing_layers -signal $::env(MIN_ROUTING_LAYER)-$::env(MAX_ROUTING_LAYER)
