# Global routing resources per layer, in place of the platform's 5 % on every layer.
# With 5 % everywhere the global router put 95 % of the wiring on Metal2 and Metal3
# (Metal4 0.8 % used) and detailed routing could not clear the Metal2 spacing and short
# violations that followed. Holding back more of Metal2 and Metal3, which also carry the
# cells' pin access, moves the longer vertical and horizontal runs up to Metal4 and Metal5.
set_global_routing_layer_adjustment Metal2 0.45
set_global_routing_layer_adjustment Metal3 0.30
set_global_routing_layer_adjustment Metal4 0.10
set_global_routing_layer_adjustment Metal5 0.10

set_routing_layers -signal $::env(MIN_ROUTING_LAYER)-$::env(MAX_ROUTING_LAYER)
