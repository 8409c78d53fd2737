# Global routing of the reorder run
#
# With the flow's layer adjustment, global routing of the reorder left 59
# overflows around its 71 macros after 60 extra iterations, and the router
# asked for a lower adjustment. We set it here rather than in the floorplan
# step so that a run resumed after clock tree synthesis takes it too.
set_global_routing_layer_adjustment M2-M7 0.10
