TESTS += top_ecc
top_ecc_TOP   := tb_top_tests
top_ecc_SRCS   = $(TOP_TESTS_SRCS)
top_ecc_FLAGS :=
top_ecc_BUILD := top_tests
top_ecc_ARGS  := +top_ecc

TESTS += top_ecc_reduced
top_ecc_reduced_TOP   := tb_top_tests
top_ecc_reduced_SRCS   = $(TOP_TESTS_SRCS)
top_ecc_reduced_FLAGS  = $(TOP_TESTS_REDUCED_FLAGS)
top_ecc_reduced_BUILD  = $(TOP_TESTS_REDUCED_BUILD)
top_ecc_reduced_ARGS  := +top_ecc

TESTS += top_ecc_window
top_ecc_window_TOP   := tb_top_tests
top_ecc_window_SRCS   = $(TOP_TESTS_SRCS)
top_ecc_window_FLAGS :=
top_ecc_window_BUILD := top_tests
top_ecc_window_ARGS  := +top_ecc +CASE=window

TESTS += top_ecc_window_reduced
top_ecc_window_reduced_TOP   := tb_top_tests
top_ecc_window_reduced_SRCS   = $(TOP_TESTS_SRCS)
top_ecc_window_reduced_FLAGS  = $(TOP_TESTS_REDUCED_FLAGS)
top_ecc_window_reduced_BUILD  = $(TOP_TESTS_REDUCED_BUILD)
top_ecc_window_reduced_ARGS  := +top_ecc +CASE=window
