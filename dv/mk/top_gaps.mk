# several thousand packets through the router of the reduced cluster, on both networks and
# both VCs, under neighbor backpressure and a neighbor's link-up held low, beside the threads'
# own mesh traffic
$(eval $(call top_run,mesh_forward-reduced,reduced,mesh_remote,+scenario=mesh_forward +max_cycles=600000,))
TOP_TESTS += top-mesh_forward-reduced
