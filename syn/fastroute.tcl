# Global-routing layers of a block with its own M6 adjustment
#
# The platform's script reserves a quarter of every layer from M2 to M7 for
# global routing. A block whose RAM macros block M1 to M4 has only M5 to M7
# above its macros, and its wires across them crowd M6. ORB_M6_ADJUSTMENT
# (syn/config.mk) gives the share of M6 that global routing keeps free there;
# every other layer keeps the platform's 0.25. The detailed router is not
# affected: it routes on the tracks as they are.

set_global_routing_layer_adjustment \
  $::env(MIN_ROUTING_LAYER)-$::env(MAX_ROUTING_LAYER) 0.25
set_global_routing_layer_adjustment M6 $::env(ORB_M6_ADJUSTMENT)
set_routing_layers -clock $::env(MIN_CLK_ROUTING_LAYER)-$::env(MAX_ROUTING_LAYER)
set_routing_layers -signal $::env(MIN_ROUTING_LAYER)-$::env(MAX_ROUTING_LAYER)
