TESTS += top_mgmt
top_mgmt_TOP   := tb_top_tests
top_mgmt_SRCS   = $(TOP_TESTS_SRCS)
top_mgmt_FLAGS :=
top_mgmt_BUILD := top_tests
top_mgmt_ARGS  := +top_mgmt

TESTS += top_mgmt_reduced
top_mgmt_reduced_TOP   := tb_top_tests
top_mgmt_reduced_SRCS   = $(TOP_TESTS_SRCS)
top_mgmt_reduced_FLAGS  = $(TOP_TESTS_REDUCED_FLAGS)
top_mgmt_reduced_BUILD  = $(TOP_TESTS_REDUCED_BUILD)
top_mgmt_reduced_ARGS  := +top_mgmt
