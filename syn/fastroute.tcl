# Global routing layers and capacity. The platform default (5 % reduction on every layer)
# left Metal4 and Metal5 almost unused and Metal2 crowded, which ended in tens of thousands
# of Metal2 spacing and short violations in detailed routing. Reserving more of Metal2 and
# Metal3 for pin access pushes the longer nets to Metal4 and Metal5.
set_global_routing_layer_adjustment Metal2 0.45
set_global_routing_layer_adjustment Metal3 0.30
set_global_routing_layer_adjustment Metal4-$::env(MAX_ROUTING_LAYER) 0.10

set_routing_layers -signal $::env(MIN_ROUTING_LAYER)-$::env(MAX_ROUTING_LAYER)
