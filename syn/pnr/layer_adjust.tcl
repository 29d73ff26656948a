# Global routing capacity per layer, on top of the platform's settings

source $::env(PLATFORM_DIR)/fastroute.tcl

foreach {layer adjustment} $::env(PNR_LAYER_ADJUSTMENT) {
  set_global_routing_layer_adjustment $layer $adjustment
}
