# streams of the other threads to one line that start while the line is out of its slice,
# beside a timed hit of thread 3 in the same slice
$(eval $(call top_run,fairness_cold,full,fairness_cold,+max_cycles=600000 +results=32,))
$(eval $(call top_run,fairness_cold-reduced,reduced,fairness_cold,+max_cycles=600000 +results=32,))
TOP_TESTS += top-fairness_cold top-fairness_cold-reduced
TOP_TARGETS += target-fairness_cold_load target-fairness_cold_store target-fairness_cold_lrsc \
  target-fairness_cold_amo_line target-fairness_cold_amo_word target-fairness_cold_amo_own
