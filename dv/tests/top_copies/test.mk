TESTS += top_copies
top_copies_TOP   := tb_top_tests
top_copies_SRCS   = $(TOP_TESTS_SRCS)
top_copies_FLAGS :=
top_copies_BUILD := top_tests
top_copies_ARGS  := +top_copies

TESTS += top_copies_reduced
top_copies_reduced_TOP   := tb_top_tests
top_copies_reduced_SRCS   = $(TOP_TESTS_SRCS)
top_copies_reduced_FLAGS  = $(TOP_TESTS_REDUCED_FLAGS)
top_copies_reduced_BUILD  = $(TOP_TESTS_REDUCED_BUILD)
top_copies_reduced_ARGS  := +top_copies

# Copies that DELETE, MODIFY and INSERT must still find, one case per
# plusarg. The runs keep going past the first error, so that every check of
# a case prints its result.
define copy_fault_test
TESTS += top_copies_$(1)
top_copies_$(1)_TOP   := tb_top_tests
top_copies_$(1)_SRCS   = $$(TOP_TESTS_SRCS)
top_copies_$(1)_FLAGS :=
top_copies_$(1)_BUILD := top_tests
top_copies_$(1)_ARGS  := +top_copy_faults +CASE=$(1) +KEEP_GOING

TESTS += top_copies_$(1)_reduced
top_copies_$(1)_reduced_TOP   := tb_top_tests
top_copies_$(1)_reduced_SRCS   = $$(TOP_TESTS_SRCS)
top_copies_$(1)_reduced_FLAGS  = $$(TOP_TESTS_REDUCED_FLAGS)
top_copies_$(1)_reduced_BUILD  = $$(TOP_TESTS_REDUCED_BUILD)
top_copies_$(1)_reduced_ARGS  := +top_copy_faults +CASE=$(1) +KEEP_GOING
endef

$(foreach case,exists_lost ovf_twice_modify ovf_twice_delete other_class_modify \
  other_class_delete exists_poison other_class_exists ovf_and_bank other_class_split_modify \
  other_class_split_delete exists_group,\
  $(eval $(call copy_fault_test,$(case))))

# A copy of the other IPv6 entry width needs four-way entries, which the
# reduced size (two ways) does not have, so this case has a full-size run only
TESTS += top_copies_other_class_v6
top_copies_other_class_v6_TOP   := tb_top_tests
top_copies_other_class_v6_SRCS   = $(TOP_TESTS_SRCS)
top_copies_other_class_v6_FLAGS :=
top_copies_other_class_v6_BUILD := top_tests
top_copies_other_class_v6_ARGS  := +top_copy_faults +CASE=other_class_v6 +KEEP_GOING
