# The random full-size top-level tests again on seeds 2 and 3, on the shared
# builds, for make regress only. run_test.sh passes +verilator+seed+1 ahead of
# the test's own arguments, and Verilator takes the last seed it is given.
EXTRA_SEEDS  := 2 3
SEEDED_TESTS := top_lookup top_churn top_corner top_ecc top_flood top_flood_defaults top_stuck \
                top_flood_scrub top_hard_churn

define seed_test
SEED_TESTS += $(1)_seed$(2)
$(1)_seed$(2)_TOP   = $$($(1)_TOP)
$(1)_seed$(2)_SRCS  = $$($(1)_SRCS)
$(1)_seed$(2)_FLAGS = $$($(1)_FLAGS)
$(1)_seed$(2)_BUILD = $$($(1)_BUILD)
$(1)_seed$(2)_ARGS  = $$($(1)_ARGS) +verilator+seed+$(2)
$(1)_seed$(2)_TIMEOUT = $$($(1)_TIMEOUT)
endef

SEED_TESTS :=
$(foreach test,$(SEEDED_TESTS),$(foreach seed,$(EXTRA_SEEDS),$(eval $(call seed_test,$(test),$(seed)))))
