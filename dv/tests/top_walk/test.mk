# Directed displacement-walk cases, one test name each, on a full-size build of
# their own. Verilator makes the cases one coroutine that takes gcc most of
# ten minutes at -Os, so this build is compiled at -O0, and its runs are short.
TOP_WALK_SRCS  = $(TOP_HARNESS_SRCS) dv/tests/top_walk/top_walk.sv dv/tests/top_walk/tb_top_walk.sv
TOP_WALK_FLAGS := -CFLAGS -O0

WALK_CASES := four_way revisit ecc depth3 fail exists chain chain_two_way

define walk_test
TESTS += top_walk_$(1)
top_walk_$(1)_TOP   := tb_top_tests
top_walk_$(1)_SRCS   = $$(TOP_WALK_SRCS)
top_walk_$(1)_FLAGS := $$(TOP_WALK_FLAGS)
top_walk_$(1)_BUILD := top_walk
top_walk_$(1)_ARGS  := +top_walk +WALK_CASE=$(1)
endef

$(foreach case,$(WALK_CASES),$(eval $(call walk_test,$(case))))

# The failing walk again, also requiring the 9 reads of a walk to depth 8
TESTS += top_walk_fail_reads
top_walk_fail_reads_TOP   := tb_top_tests
top_walk_fail_reads_SRCS   = $(TOP_WALK_SRCS)
top_walk_fail_reads_FLAGS := $(TOP_WALK_FLAGS)
top_walk_fail_reads_BUILD := top_walk
top_walk_fail_reads_ARGS  := +top_walk +WALK_CASE=fail +WALK_READS
