# a cluster reset alone under mesh traffic, each case on the reduced build and all of them on
# the full build: requests and line writes sent to the cluster in reset, requests held by its
# slices, a neighbor's line write and the cluster's own cut by the reset, packets through the
# cluster, and the first requests after the reset
TOP_MESH_RESET_TESTS := mesh_reset_requests mesh_reset_slices mesh_reset_line_in mesh_reset_line_out \
  mesh_reset_transit mesh_reset_first
$(foreach t,$(TOP_MESH_RESET_TESTS),$(eval $(call top_reset,$(t)-reduced,$(t),$(TOP_SEED),reduced)))
$(eval $(call top_reset,mesh_reset_answers,mesh_reset_answers,$(TOP_SEED)))
TOP_TESTS += $(addsuffix -reduced,$(addprefix top-,$(TOP_MESH_RESET_TESTS))) top-mesh_reset_answers
TOP_SWEEP_REDUCED += $(addsuffix -reduced,$(addprefix top-,$(TOP_MESH_RESET_TESTS)))
TOP_SWEEP_FULL += top-mesh_reset_answers
