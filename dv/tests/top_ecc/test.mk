TESTS += top_ecc
top_ecc_TOP   := tb_top_tests
top_ecc_SRCS   = $(TOP_TESTS_SRCS)
top_ecc_FLAGS :=
top_ecc_BUILD := top_tests
top_ecc_ARGS  := +top_ecc
