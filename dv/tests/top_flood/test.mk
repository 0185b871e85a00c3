TESTS += top_flood
top_flood_TOP   := tb_top_tests
top_flood_SRCS   = $(TOP_TESTS_SRCS)
top_flood_FLAGS :=
top_flood_BUILD := top_tests
top_flood_ARGS  := +top_flood

TESTS += top_flood_reduced
top_flood_reduced_TOP   := tb_top_tests
top_flood_reduced_SRCS   = $(TOP_TESTS_SRCS)
top_flood_reduced_FLAGS  = $(TOP_TESTS_REDUCED_FLAGS)
top_flood_reduced_BUILD  = $(TOP_TESTS_REDUCED_BUILD)
top_flood_reduced_ARGS  := +top_flood +FLOOD_CYCLES=200000 +REFILL_CYCLES=100000 +FLIP_GAP=32

TESTS += top_flood_defaults
top_flood_defaults_TOP   := tb_top_tests
top_flood_defaults_SRCS   = $(TOP_TESTS_SRCS)
top_flood_defaults_FLAGS :=
top_flood_defaults_BUILD := top_tests
top_flood_defaults_ARGS  := +top_flood +CASE=defaults

TESTS += top_flood_defaults_reduced
top_flood_defaults_reduced_TOP   := tb_top_tests
top_flood_defaults_reduced_SRCS   = $(TOP_TESTS_SRCS)
top_flood_defaults_reduced_FLAGS  = $(TOP_TESTS_REDUCED_FLAGS)
top_flood_defaults_reduced_BUILD  = $(TOP_TESTS_REDUCED_BUILD)
top_flood_defaults_reduced_ARGS  := +top_flood +CASE=defaults

TESTS += top_flood_scrub
top_flood_scrub_TOP   := tb_top_tests
top_flood_scrub_SRCS   = $(TOP_TESTS_SRCS)
top_flood_scrub_FLAGS :=
top_flood_scrub_BUILD := top_tests
top_flood_scrub_ARGS  := +top_flood +CASE=scrub +SCRUB_RATE=64 +PASSES=0 +ROUTES=300

TESTS += top_flood_scrub_reduced
top_flood_scrub_reduced_TOP   := tb_top_tests
top_flood_scrub_reduced_SRCS   = $(TOP_TESTS_SRCS)
top_flood_scrub_reduced_FLAGS  = $(TOP_TESTS_REDUCED_FLAGS)
top_flood_scrub_reduced_BUILD  = $(TOP_TESTS_REDUCED_BUILD)
top_flood_scrub_reduced_ARGS  := +top_flood +CASE=scrub +SCRUB_RATE=256 +PASSES=20 +FLIP_GAP=32

# The scrub pass at the reset rate of 256 and full size, about two million
# cycles, too long for CI; run it by name (TESTS_ONLY=top_flood_scrub_long)
# with RUN_TIMEOUT raised
top_flood_scrub_long_TOP   := tb_top_tests
top_flood_scrub_long_SRCS   = $(TOP_TESTS_SRCS)
top_flood_scrub_long_FLAGS :=
top_flood_scrub_long_BUILD := top_tests
top_flood_scrub_long_ARGS  := +top_flood +CASE=scrub +SCRUB_RATE=256 +PASSES=1

# The same on seeds 2 and 3, which make flood runs beside seed 1
define flood_long_seed
top_flood_scrub_long_seed$(1)_TOP   = $$(top_flood_scrub_long_TOP)
top_flood_scrub_long_seed$(1)_SRCS  = $$(top_flood_scrub_long_SRCS)
top_flood_scrub_long_seed$(1)_FLAGS = $$(top_flood_scrub_long_FLAGS)
top_flood_scrub_long_seed$(1)_BUILD = $$(top_flood_scrub_long_BUILD)
top_flood_scrub_long_seed$(1)_ARGS  = $$(top_flood_scrub_long_ARGS) +verilator+seed+$(1)
endef
$(foreach seed,2 3,$(eval $(call flood_long_seed,$(seed))))
