TESTS += top_reset
top_reset_TOP   := tb_top_tests
top_reset_SRCS   = $(TOP_TESTS_SRCS)
top_reset_FLAGS :=
top_reset_BUILD := top_tests
top_reset_ARGS  := +top_reset

TESTS += top_reset_reduced
top_reset_reduced_TOP   := tb_top_tests
top_reset_reduced_SRCS   = $(TOP_TESTS_SRCS)
top_reset_reduced_FLAGS  = $(TOP_TESTS_REDUCED_FLAGS)
top_reset_reduced_BUILD  = $(TOP_TESTS_REDUCED_BUILD)
top_reset_reduced_ARGS  := +top_reset

TESTS += top_reset_edge
top_reset_edge_TOP   := tb_top_tests
top_reset_edge_SRCS   = $(TOP_TESTS_SRCS)
top_reset_edge_FLAGS :=
top_reset_edge_BUILD := top_tests
top_reset_edge_ARGS  := +top_reset_edge

TESTS += top_reset_edge_reduced
top_reset_edge_reduced_TOP   := tb_top_tests
top_reset_edge_reduced_SRCS   = $(TOP_TESTS_SRCS)
top_reset_edge_reduced_FLAGS  = $(TOP_TESTS_REDUCED_FLAGS)
top_reset_edge_reduced_BUILD  = $(TOP_TESTS_REDUCED_BUILD)
top_reset_edge_reduced_ARGS  := +top_reset_edge

# The power-up case alone on more seeds, since each seed is a power-up state
# of its own. The full-size runs share the top_tests build and so run in make
# regress only.
RESET_EDGE_SEEDS := 2 3 4 5 6 7 8 9 10 11 12 13 14 15 16

define reset_edge_power
TESTS += top_reset_edge_power_seed$(1) top_reset_edge_power_reduced_seed$(1)
top_reset_edge_power_seed$(1)_TOP   := tb_top_tests
top_reset_edge_power_seed$(1)_SRCS   = $$(TOP_TESTS_SRCS)
top_reset_edge_power_seed$(1)_FLAGS :=
top_reset_edge_power_seed$(1)_BUILD := top_tests
top_reset_edge_power_seed$(1)_ARGS  := +top_reset_edge +CASE=power +verilator+seed+$(1)
top_reset_edge_power_reduced_seed$(1)_TOP   := tb_top_tests
top_reset_edge_power_reduced_seed$(1)_SRCS   = $$(TOP_TESTS_SRCS)
top_reset_edge_power_reduced_seed$(1)_FLAGS  = $$(TOP_TESTS_REDUCED_FLAGS)
top_reset_edge_power_reduced_seed$(1)_BUILD  = $$(TOP_TESTS_REDUCED_BUILD)
top_reset_edge_power_reduced_seed$(1)_ARGS  := +top_reset_edge +CASE=power +verilator+seed+$(1)
endef

$(foreach seed,$(RESET_EDGE_SEEDS),$(eval $(call reset_edge_power,$(seed))))
