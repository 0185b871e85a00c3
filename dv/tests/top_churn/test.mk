TESTS += top_churn
top_churn_TOP   := tb_top_tests
top_churn_SRCS   = $(TOP_TESTS_SRCS)
top_churn_FLAGS :=
top_churn_BUILD := top_tests
top_churn_ARGS  := +top_churn

TESTS += top_churn_reduced
top_churn_reduced_TOP   := tb_top_tests
top_churn_reduced_SRCS   = $(TOP_TESTS_SRCS)
top_churn_reduced_FLAGS  = $(TOP_TESTS_REDUCED_FLAGS)
top_churn_reduced_BUILD  = $(TOP_TESTS_REDUCED_BUILD)
top_churn_reduced_ARGS  := +top_churn +OPS=20000 +STRESSED_OPS=2000

# The full 20,000-operation churn of the requirements, too long for CI; run
# it by name (TESTS_ONLY=top_churn_long) with RUN_TIMEOUT raised
top_churn_long_TOP   := tb_top_tests
top_churn_long_SRCS   = $(TOP_TESTS_SRCS)
top_churn_long_FLAGS :=
top_churn_long_BUILD := top_tests
top_churn_long_ARGS  := +top_churn +OPS=20000
