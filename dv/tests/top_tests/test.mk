# Sources of the shared full-size top-level build; the tests register themselves
TOP_HARNESS_SRCS := -f rtl/wtn.f $(sort $(wildcard dv/checkers/wtn_*_chk.sv)) \
  dv/checkers/wtn_bind.sv dv/tb/wtn_tb_pkg.sv dv/tb/wtn_acl_model.sv dv/tb/wtn_tb_top.sv
TOP_TESTS_SRCS := $(TOP_HARNESS_SRCS) \
  $(sort $(filter-out dv/tests/top_walk/%,$(wildcard dv/tests/top_*/top_*.sv))) \
  dv/tests/top_tests/tb_top_tests.sv

# The same harness at the reduced configuration, one build shared by the
# tests that name TOP_TESTS_REDUCED_BUILD
TOP_TESTS_REDUCED_FLAGS := -DWTN_REDUCED
TOP_TESTS_REDUCED_BUILD := top_tests_reduced
