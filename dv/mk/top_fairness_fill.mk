# fairness beside AMOs of 31 threads to one word whose line is being filled, in five placements
# of the probe thread and the slice, timed after the stream's start and after a refill
FAIRNESS_FILL_PLACEMENTS := t3_s7 t17_s7 t16_s0 t25_s6 t26_s3
$(eval $(call top_run,fairness_fill,full,fairness_fill,+max_cycles=600000 +results=30,))
TOP_TESTS += top-fairness_fill
TOP_TARGETS += $(foreach p,$(FAIRNESS_FILL_PLACEMENTS),target-fairness_fill_$(p) target-fairness_fill_$(p)_refill)
