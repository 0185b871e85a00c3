TESTS += top_churn
top_churn_TOP   := tb_top_tests
top_churn_SRCS   = $(TOP_TESTS_SRCS)
top_churn_FLAGS :=
top_churn_BUILD := top_tests
top_churn_ARGS  := +top_churn
