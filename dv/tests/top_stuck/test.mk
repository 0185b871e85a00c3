# Stuck bits in a hot row and in a default entry under saturating searches,
# with the same command sequence timed with and without the fault
TESTS += top_stuck
top_stuck_TOP   := tb_top_tests
top_stuck_SRCS   = $(TOP_TESTS_SRCS)
top_stuck_FLAGS :=
top_stuck_BUILD := top_tests
top_stuck_ARGS  := +top_stuck

TESTS += top_stuck_reduced
top_stuck_reduced_TOP   := tb_top_tests
top_stuck_reduced_SRCS   = $(TOP_TESTS_SRCS)
top_stuck_reduced_FLAGS  = $(TOP_TESTS_REDUCED_FLAGS)
top_stuck_reduced_BUILD  = $(TOP_TESTS_REDUCED_BUILD)
top_stuck_reduced_ARGS  := +top_stuck
