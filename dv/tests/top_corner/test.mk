TESTS += top_corner
top_corner_TOP   := tb_top_tests
top_corner_SRCS   = $(TOP_TESTS_SRCS)
top_corner_FLAGS :=
top_corner_BUILD := top_tests
top_corner_ARGS  := +top_corner
