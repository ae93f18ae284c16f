# Run by the flow before global route of eul_cal (PRE_GLOBAL_ROUTE_TCL in
# syn/config.mk). The floorplan stage reserves half of every routing layer
# (the flow's ROUTING_LAYER_ADJUSTMENT of 0.5), and global routing of the
# reduced eul_cal ended with 75 overflowing cells, in the channels between
# its register files. This reserves 40 percent instead, on the layers the
# flow routes on.
set_global_routing_layer_adjustment M2-M7 0.4
