# Dense fills until the first FULL: IPv4, two-way and four-way IPv6, one table
# in 64 VRFs, then the same at the reduced configuration. make regress sends
# inserts in batches of 16 until the first spill to the overflow store, with
# searches offered in 20% of cycles.
TESTS += top_fill_v4
top_fill_v4_TOP   := tb_top_tests
top_fill_v4_SRCS   = $(TOP_TESTS_SRCS)
top_fill_v4_FLAGS :=
top_fill_v4_BUILD := top_tests
top_fill_v4_ARGS  := +top_fill +FILL=v4 +BATCH=16 +SEARCH_RATE=20

TESTS += top_fill_v6s
top_fill_v6s_TOP   := tb_top_tests
top_fill_v6s_SRCS   = $(TOP_TESTS_SRCS)
top_fill_v6s_FLAGS :=
top_fill_v6s_BUILD := top_tests
top_fill_v6s_ARGS  := +top_fill +FILL=v6s +BATCH=16 +SEARCH_RATE=20

TESTS += top_fill_v6l
top_fill_v6l_TOP   := tb_top_tests
top_fill_v6l_SRCS   = $(TOP_TESTS_SRCS)
top_fill_v6l_FLAGS :=
top_fill_v6l_BUILD := top_tests
top_fill_v6l_ARGS  := +top_fill +FILL=v6l +BATCH=16 +SEARCH_RATE=20

TESTS += top_fill_vrf
top_fill_vrf_TOP   := tb_top_tests
top_fill_vrf_SRCS   = $(TOP_TESTS_SRCS)
top_fill_vrf_FLAGS :=
top_fill_vrf_BUILD := top_tests
top_fill_vrf_ARGS  := +top_fill +FILL=vrf +BATCH=16 +SEARCH_RATE=20

TESTS += top_fill_v4_reduced
top_fill_v4_reduced_TOP   := tb_top_tests
top_fill_v4_reduced_SRCS   = $(TOP_TESTS_SRCS)
top_fill_v4_reduced_FLAGS  = $(TOP_TESTS_REDUCED_FLAGS)
top_fill_v4_reduced_BUILD  = $(TOP_TESTS_REDUCED_BUILD)
top_fill_v4_reduced_ARGS  := +top_fill +FILL=v4

TESTS += top_fill_v6s_reduced
top_fill_v6s_reduced_TOP   := tb_top_tests
top_fill_v6s_reduced_SRCS   = $(TOP_TESTS_SRCS)
top_fill_v6s_reduced_FLAGS  = $(TOP_TESTS_REDUCED_FLAGS)
top_fill_v6s_reduced_BUILD  = $(TOP_TESTS_REDUCED_BUILD)
top_fill_v6s_reduced_ARGS  := +top_fill +FILL=v6s

TESTS += top_fill_vrf_reduced
top_fill_vrf_reduced_TOP   := tb_top_tests
top_fill_vrf_reduced_SRCS   = $(TOP_TESTS_SRCS)
top_fill_vrf_reduced_FLAGS  = $(TOP_TESTS_REDUCED_FLAGS)
top_fill_vrf_reduced_BUILD  = $(TOP_TESTS_REDUCED_BUILD)
top_fill_vrf_reduced_ARGS  := +top_fill +FILL=vrf

# The full-size fills one insert at a time, for exact figures (outside CI)
FILL_EXACT_TESTS := top_fill_v4_exact top_fill_v6s_exact top_fill_v6l_exact top_fill_vrf_exact

top_fill_v4_exact_TOP   := tb_top_tests
top_fill_v4_exact_SRCS   = $(TOP_TESTS_SRCS)
top_fill_v4_exact_FLAGS :=
top_fill_v4_exact_BUILD := top_tests
top_fill_v4_exact_ARGS  := +top_fill +FILL=v4

top_fill_v6s_exact_TOP   := tb_top_tests
top_fill_v6s_exact_SRCS   = $(TOP_TESTS_SRCS)
top_fill_v6s_exact_FLAGS :=
top_fill_v6s_exact_BUILD := top_tests
top_fill_v6s_exact_ARGS  := +top_fill +FILL=v6s

top_fill_v6l_exact_TOP   := tb_top_tests
top_fill_v6l_exact_SRCS   = $(TOP_TESTS_SRCS)
top_fill_v6l_exact_FLAGS :=
top_fill_v6l_exact_BUILD := top_tests
top_fill_v6l_exact_ARGS  := +top_fill +FILL=v6l

top_fill_vrf_exact_TOP   := tb_top_tests
top_fill_vrf_exact_SRCS   = $(TOP_TESTS_SRCS)
top_fill_vrf_exact_FLAGS :=
top_fill_vrf_exact_BUILD := top_tests
top_fill_vrf_exact_ARGS  := +top_fill +FILL=vrf
