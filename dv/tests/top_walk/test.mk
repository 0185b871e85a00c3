# Directed displacement-walk cases, one test name each, on the shared full-size build
WALK_CASES := four_way revisit ecc depth3 fail exists

define walk_test
TESTS += top_walk_$(1)
top_walk_$(1)_TOP   := tb_top_tests
top_walk_$(1)_SRCS   = $$(TOP_TESTS_SRCS)
top_walk_$(1)_FLAGS :=
top_walk_$(1)_BUILD := top_tests
top_walk_$(1)_ARGS  := +top_walk +WALK_CASE=$(1)
endef

$(foreach case,$(WALK_CASES),$(eval $(call walk_test,$(case))))

# The failing walk again, also requiring the 9 reads of a walk to depth 8
TESTS += top_walk_fail_reads
top_walk_fail_reads_TOP   := tb_top_tests
top_walk_fail_reads_SRCS   = $(TOP_TESTS_SRCS)
top_walk_fail_reads_FLAGS :=
top_walk_fail_reads_BUILD := top_tests
top_walk_fail_reads_ARGS  := +top_walk +WALK_CASE=fail +WALK_READS
