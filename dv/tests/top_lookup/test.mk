TESTS += top_lookup
top_lookup_TOP   := tb_top_tests
top_lookup_SRCS   = $(TOP_TESTS_SRCS)
top_lookup_FLAGS :=
top_lookup_BUILD := top_tests
top_lookup_ARGS  := +top_lookup +V4_MIX=dv/tests/cases/v4_length_mix.txt +V6_MIX=dv/tests/cases/v6_length_mix.txt
