# Global routing layers and capacities

# Keep part of each layer free for the detailed router. The platform
# reserves only 5%, which leaves the dense bit-slice logic with more overlaps
# than the detailed router can clear. Metal2 also carries the pin access of
# every cell, so it keeps more.
set_routing_layers -signal $::env(MIN_ROUTING_LAYER)-$::env(MAX_ROUTING_LAYER)
set_global_routing_layer_adjustment $::env(MIN_ROUTING_LAYER)-$::env(MAX_ROUTING_LAYER) \
  $::env(ROUTING_LAYER_ADJUSTMENT)
set_global_routing_layer_adjustment Metal2 0.30
