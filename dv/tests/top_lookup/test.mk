TESTS += top_lookup
top_lookup_TOP   := tb_top_tests
top_lookup_SRCS   = $(TOP_TESTS_SRCS)
top_lookup_FLAGS :=
top_lookup_BUILD := top_tests
top_lookup_ARGS  := +top_lookup +V4_MIX=dv/tests/cases/v4_length_mix.txt +V6_MIX=dv/tests/cases/v6_length_mix.txt

TESTS += top_lookup_reduced
top_lookup_reduced_TOP   := tb_top_tests
top_lookup_reduced_SRCS   = $(TOP_TESTS_SRCS)
top_lookup_reduced_FLAGS  = $(TOP_TESTS_REDUCED_FLAGS)
top_lookup_reduced_BUILD  = $(TOP_TESTS_REDUCED_BUILD)
top_lookup_reduced_ARGS  := +top_lookup +V4_MIX=dv/tests/cases/v4_length_mix_reduced.txt +V6_MIX=dv/tests/cases/v6_length_mix_reduced.txt +V4_ROUTES=60 +V6_ROUTES=30 +CHURN_OPS=3000
