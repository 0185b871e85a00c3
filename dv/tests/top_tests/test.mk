# Sources of the shared full-size top-level build; the tests register themselves
TOP_TESTS_SRCS := -f rtl/wtn.f $(sort $(wildcard dv/checkers/wtn_*_chk.sv)) \
  dv/checkers/wtn_bind.sv dv/tb/wtn_tb_pkg.sv dv/tb/wtn_tb_top.sv \
  $(sort $(wildcard dv/tests/top_*/top_*.sv)) dv/tests/top_tests/tb_top_tests.sv
