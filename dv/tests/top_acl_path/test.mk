TESTS += top_acl_path
top_acl_path_TOP   := tb_top_tests
top_acl_path_SRCS   = $(TOP_TESTS_SRCS)
top_acl_path_FLAGS :=
top_acl_path_BUILD := top_tests
top_acl_path_ARGS  := +top_acl_path

TESTS += top_acl_path_reduced
top_acl_path_reduced_TOP   := tb_top_tests
top_acl_path_reduced_SRCS   = $(TOP_TESTS_SRCS)
top_acl_path_reduced_FLAGS  = $(TOP_TESTS_REDUCED_FLAGS)
top_acl_path_reduced_BUILD  = $(TOP_TESTS_REDUCED_BUILD)
top_acl_path_reduced_ARGS  := +top_acl_path
