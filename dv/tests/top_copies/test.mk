TESTS += top_copies
top_copies_TOP   := tb_top_tests
top_copies_SRCS   = $(TOP_TESTS_SRCS)
top_copies_FLAGS :=
top_copies_BUILD := top_tests
top_copies_ARGS  := +top_copies

TESTS += top_copies_reduced
top_copies_reduced_TOP   := tb_top_tests
top_copies_reduced_SRCS   = $(TOP_TESTS_SRCS)
top_copies_reduced_FLAGS  = $(TOP_TESTS_REDUCED_FLAGS)
top_copies_reduced_BUILD  = $(TOP_TESTS_REDUCED_BUILD)
top_copies_reduced_ARGS  := +top_copies
