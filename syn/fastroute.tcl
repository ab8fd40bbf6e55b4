# Global-routing layers of a block with its own M6 adjustment
#
# The platform's script reserves a quarter of every layer from M2 to M7 for
# global routing. A block whose RAM macros block M1 to M4 has only M5 to M7
# above its macros, and its wires across them crowd M6. This script runs the
# platform's and then gives M6 the share that ORB_M6_ADJUSTMENT names
# (syn/config.mk). The detailed router is not affected: it routes on the
# tracks as they are.

source $::env(PLATFORM_DIR)/fastroute.tcl
set_global_routing_layer_adjustment M6 $::env(ORB_M6_ADJUSTMENT)
