# Top-level tests of configuration in operation, of the event path, and a
# random soak: each links the Verilated top level of top.mk with the harness.
TOP_MORE_BUILD := $(BUILD)/top_more
TOP_MORE_NAMES := config events soak
# Fixed, named seeds, so that a failure can be replayed.
TOP_MORE_SEEDS := 1 2 20261218
TOP_MORE_SOAK_SEEDS := 3 17 4242 20261218
TOP_MORE_TIMEOUT := 300
# Cycle watchdogs of the harness, well above what each test needs.
TOP_MORE_CONFIG_ARGS := +watchdog=2000000
TOP_MORE_EVENTS_ARGS := +watchdog=1000000
TOP_MORE_SOAK_ARGS := +watchdog=2600000 +soak_cycles=2000000

$(foreach t,$(TOP_MORE_NAMES),$(eval $(call TOP_BINARY,$(TOP_MORE_BUILD)/test_$(t),tests/top/test_$(t).cpp)))

TOP_TESTS += top-config top-events top-soak
.PHONY: top-config top-events top-soak
top-config: $(TOP_MORE_BUILD)/test_config
	tests/run_seeds.sh $< $(TOP_MORE_BUILD)/logs/config $(TOP_MORE_TIMEOUT) $(TOP_MORE_SEEDS) \
		-- $(TOP_MORE_CONFIG_ARGS)

top-events: $(TOP_MORE_BUILD)/test_events
	tests/run_seeds.sh $< $(TOP_MORE_BUILD)/logs/events $(TOP_MORE_TIMEOUT) $(TOP_MORE_SEEDS) \
		-- $(TOP_MORE_EVENTS_ARGS)

top-soak: $(TOP_MORE_BUILD)/test_soak
	tests/run_seeds.sh $< $(TOP_MORE_BUILD)/logs/soak $(TOP_MORE_TIMEOUT) $(TOP_MORE_SOAK_SEEDS) \
		-- $(TOP_MORE_SOAK_ARGS)

# The same tests at the second parameter set (tests/top/params.mk); the soak
# is shortened to keep the suite's run time.
TOP_MORE_P2_BUILD := $(BUILD)/top_more-p2
TOP_MORE_P2_SOAK_ARGS := +watchdog=700000 +soak_cycles=500000
$(foreach t,$(TOP_MORE_NAMES),$(eval $(call TOP_BINARY_SET,$(TOP_MORE_P2_BUILD)/test_$(t),tests/top/test_$(t).cpp,p2)))
$(eval $(call TOP_RUN_RULES,top-config-p2,$(TOP_MORE_P2_BUILD)/test_config,$(TOP_MORE_P2_BUILD)/logs/config,$(TOP_MORE_TIMEOUT),$(TOP_MORE_SEEDS),$(TOP_MORE_CONFIG_ARGS)))
$(eval $(call TOP_RUN_RULES,top-events-p2,$(TOP_MORE_P2_BUILD)/test_events,$(TOP_MORE_P2_BUILD)/logs/events,$(TOP_MORE_TIMEOUT),$(TOP_MORE_SEEDS),$(TOP_MORE_EVENTS_ARGS)))
$(eval $(call TOP_RUN_RULES,top-soak-p2,$(TOP_MORE_P2_BUILD)/test_soak,$(TOP_MORE_P2_BUILD)/logs/soak,$(TOP_MORE_TIMEOUT),$(TOP_MORE_SOAK_SEEDS),$(TOP_MORE_P2_SOAK_ARGS)))

# The lost rule across an rst_sys taken with tck stopped (TCK events while
# the event FIFO's write side is in reset), at both parameter sets.
$(eval $(call TOP_BINARY,$(TOP_MORE_BUILD)/test_events_reset,tests/top/test_events_reset.cpp))
$(eval $(call TOP_BINARY_SET,$(TOP_MORE_P2_BUILD)/test_events_reset,tests/top/test_events_reset.cpp,p2))
$(eval $(call TOP_RUN_RULES,top-events-reset,$(TOP_MORE_BUILD)/test_events_reset,$(TOP_MORE_BUILD)/logs/events_reset,$(TOP_MORE_TIMEOUT),$(TOP_MORE_SEEDS),$(TOP_MORE_EVENTS_ARGS)))
$(eval $(call TOP_RUN_RULES,top-events-reset-p2,$(TOP_MORE_P2_BUILD)/test_events_reset,$(TOP_MORE_P2_BUILD)/logs/events_reset,$(TOP_MORE_TIMEOUT),$(TOP_MORE_SEEDS),$(TOP_MORE_EVENTS_ARGS)))
