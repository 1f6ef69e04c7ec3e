# Global route layer capacity

# Lower the capacity cut of the signal layers from the platform's 25%
set lower [expr {[info exists ::env(MIN_ROUTING_LAYER)] ? $::env(MIN_ROUTING_LAYER) : "M2"}]
set upper [expr {[info exists ::env(MAX_ROUTING_LAYER)] ? $::env(MAX_ROUTING_LAYER) : "M7"}]
set_global_routing_layer_adjustment $lower-$upper $::env(MBO_GRT_LAYER_ADJUSTMENT)
