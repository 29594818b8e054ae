# reset rules of the architecture's Reset section, each on the reduced build: a one-cycle
# cluster reset around AXI4-Lite writes, fabric resets in block moves and window reads, cluster
# resets with write beats taken ahead of their address, and resets in mid line write
TOP_RESET_TESTS := reset_pulse reset_fabric_block reset_orphan reset_line
$(foreach t,$(TOP_RESET_TESTS),$(eval $(call top_reset,$(t),$(t),$(TOP_SEED),reduced)))
$(eval $(call top_reset,reset_pulse-s2,reset_pulse,23,reduced))
TOP_TESTS += $(addprefix top-,$(TOP_RESET_TESTS)) top-reset_pulse-s2

# fabric resets under a global barrier that a tree child holds, and under the frozen
# contribution of a cluster reset
$(eval $(call top_run,bar_fabric-reduced,reduced,bar_fabric,+scenario=bar_fabric +max_cycles=200000,))
TOP_TESTS += top-bar_fabric-reduced
