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
