# The platform takes 5 % off every layer for global routing, so the global router puts nearly all
# wire on Metal2 and Metal3, between the cell pins, and reports no overflow where the detailed
# router later finds thousands of violations. Taking more off the lower layers moves the longer
# nets up to Metal4 and Metal5.
set_global_routing_layer_adjustment Metal2 0.4
set_global_routing_layer_adjustment Metal3 0.3
set_global_routing_layer_adjustment Metal4-Metal5 0.1

set_routing_layers -signal $::env(MIN_ROUTING_LAYER)-$::env(MAX_ROUTING_LAYER)
