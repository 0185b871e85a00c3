# ACL classification at the top level, each case at the full and the reduced size

TESTS += top_acl
top_acl_TOP   := tb_top_tests
top_acl_SRCS   = $(TOP_TESTS_SRCS)
top_acl_FLAGS :=
top_acl_BUILD := top_tests
top_acl_ARGS  := +top_acl +CASE=random

TESTS += top_acl_reduced
top_acl_reduced_TOP   := tb_top_tests
top_acl_reduced_SRCS   = $(TOP_TESTS_SRCS)
top_acl_reduced_FLAGS  = $(TOP_TESTS_REDUCED_FLAGS)
top_acl_reduced_BUILD  = $(TOP_TESTS_REDUCED_BUILD)
top_acl_reduced_ARGS  := +top_acl +CASE=random

TESTS += top_acl_directed
top_acl_directed_TOP   := tb_top_tests
top_acl_directed_SRCS   = $(TOP_TESTS_SRCS)
top_acl_directed_FLAGS :=
top_acl_directed_BUILD := top_tests
top_acl_directed_ARGS  := +top_acl +CASE=directed

TESTS += top_acl_directed_reduced
top_acl_directed_reduced_TOP   := tb_top_tests
top_acl_directed_reduced_SRCS   = $(TOP_TESTS_SRCS)
top_acl_directed_reduced_FLAGS  = $(TOP_TESTS_REDUCED_FLAGS)
top_acl_directed_reduced_BUILD  = $(TOP_TESTS_REDUCED_BUILD)
top_acl_directed_reduced_ARGS  := +top_acl +CASE=directed

TESTS += top_acl_checker
top_acl_checker_TOP   := tb_top_tests
top_acl_checker_SRCS   = $(TOP_TESTS_SRCS)
top_acl_checker_FLAGS :=
top_acl_checker_BUILD := top_tests
top_acl_checker_ARGS  := +top_acl +CASE=checker

TESTS += top_acl_checker_reduced
top_acl_checker_reduced_TOP   := tb_top_tests
top_acl_checker_reduced_SRCS   = $(TOP_TESTS_SRCS)
top_acl_checker_reduced_FLAGS  = $(TOP_TESTS_REDUCED_FLAGS)
top_acl_checker_reduced_BUILD  = $(TOP_TESTS_REDUCED_BUILD)
top_acl_checker_reduced_ARGS  := +top_acl +CASE=checker

TESTS += top_acl_ovf
top_acl_ovf_TOP   := tb_top_tests
top_acl_ovf_SRCS   = $(TOP_TESTS_SRCS)
top_acl_ovf_FLAGS :=
top_acl_ovf_BUILD := top_tests
top_acl_ovf_ARGS  := +top_acl +CASE=ovf

TESTS += top_acl_ovf_reduced
top_acl_ovf_reduced_TOP   := tb_top_tests
top_acl_ovf_reduced_SRCS   = $(TOP_TESTS_SRCS)
top_acl_ovf_reduced_FLAGS  = $(TOP_TESTS_REDUCED_FLAGS)
top_acl_ovf_reduced_BUILD  = $(TOP_TESTS_REDUCED_BUILD)
top_acl_ovf_reduced_ARGS  := +top_acl +CASE=ovf

TESTS += top_acl_flip
top_acl_flip_TOP   := tb_top_tests
top_acl_flip_SRCS   = $(TOP_TESTS_SRCS)
top_acl_flip_FLAGS :=
top_acl_flip_BUILD := top_tests
top_acl_flip_ARGS  := +top_acl +CASE=flip

TESTS += top_acl_flip_reduced
top_acl_flip_reduced_TOP   := tb_top_tests
top_acl_flip_reduced_SRCS   = $(TOP_TESTS_SRCS)
top_acl_flip_reduced_FLAGS  = $(TOP_TESTS_REDUCED_FLAGS)
top_acl_flip_reduced_BUILD  = $(TOP_TESTS_REDUCED_BUILD)
top_acl_flip_reduced_ARGS  := +top_acl +CASE=flip

TESTS += top_acl_reset
top_acl_reset_TOP   := tb_top_tests
top_acl_reset_SRCS   = $(TOP_TESTS_SRCS)
top_acl_reset_FLAGS :=
top_acl_reset_BUILD := top_tests
top_acl_reset_ARGS  := +top_acl +CASE=reset

TESTS += top_acl_reset_reduced
top_acl_reset_reduced_TOP   := tb_top_tests
top_acl_reset_reduced_SRCS   = $(TOP_TESTS_SRCS)
top_acl_reset_reduced_FLAGS  = $(TOP_TESTS_REDUCED_FLAGS)
top_acl_reset_reduced_BUILD  = $(TOP_TESTS_REDUCED_BUILD)
top_acl_reset_reduced_ARGS  := +top_acl +CASE=reset
