# Global routing layers of the units that set WKL_LAYER_ADJUSTMENT

# The platform's own script reserves a quarter of every layer's tracks. The memory
# BIST controller's wide collar buses overflow a few edges with that reserve, and
# detailed routing meets its DRC rules with less, so it is lowered for that unit.
set_global_routing_layer_adjustment $::env(MIN_ROUTING_LAYER)-$::env(MAX_ROUTING_LAYER) \
  $::env(WKL_LAYER_ADJUSTMENT)
set_routing_layers -clock $::env(MIN_CLK_ROUTING_LAYER)-$::env(MAX_ROUTING_LAYER)
set_routing_layers -signal $::env(MIN_ROUTING_LAYER)-$::env(MAX_ROUTING_LAYER)
