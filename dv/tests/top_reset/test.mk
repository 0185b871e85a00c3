TESTS += top_reset
top_reset_TOP   := tb_top_tests
top_reset_SRCS   = $(TOP_TESTS_SRCS)
top_reset_FLAGS :=
top_reset_BUILD := top_tests
top_reset_ARGS  := +top_reset
