TESTS += top_corner
top_corner_TOP   := tb_top_tests
top_corner_SRCS   = $(TOP_TESTS_SRCS)
top_corner_FLAGS :=
top_corner_BUILD := top_tests
top_corner_ARGS  := +top_corner

TESTS += top_corner_reduced
top_corner_reduced_TOP   := tb_top_tests
top_corner_reduced_SRCS   = $(TOP_TESTS_SRCS)
top_corner_reduced_FLAGS  = $(TOP_TESTS_REDUCED_FLAGS)
top_corner_reduced_BUILD  = $(TOP_TESTS_REDUCED_BUILD)
top_corner_reduced_ARGS  := +top_corner
