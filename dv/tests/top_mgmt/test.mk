TESTS += top_mgmt
top_mgmt_TOP   := tb_top_tests
top_mgmt_SRCS   = $(TOP_TESTS_SRCS)
top_mgmt_FLAGS :=
top_mgmt_BUILD := top_tests
top_mgmt_ARGS  := +top_mgmt
