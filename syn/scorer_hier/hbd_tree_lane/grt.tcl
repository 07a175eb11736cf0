# The incremental global route after hold repair stopped on a tool error
# (GRT-0183, heap underflow during 3D maze routing) with the platform's layer
# adjustment of 0.25, set at floorplan. The lane's global route runs with 0.20,
# which gives the maze router other capacities.
source [file join [file dirname [info script]] .. .. repair_buffers.tcl]
set_global_routing_layer_adjustment $::env(MIN_ROUTING_LAYER)-$::env(MAX_ROUTING_LAYER) 0.20
