# Directed top-level tests for gaps that make coverage found (doc/spec.rst,
# Test plan and coverage), at the default parameter set. After top.mk, whose
# TOP_BINARY and TOP_RUN_RULES they use.
$(eval $(call TOP_BINARY,$(TOP_BUILD)/test_cov_guard_lost,tests/top/test_cov_guard_lost.cpp))
$(eval $(call TOP_RUN_RULES,top-cov-guard-lost,$(TOP_BUILD)/test_cov_guard_lost,$(TOP_BUILD)/logs/cov_guard_lost,$(TOP_TIMEOUT),$(TOP_SEEDS),+watchdog=300000))
