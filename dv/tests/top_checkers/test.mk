# Legal sequences once refused by the bound checkers: a second FLUSH_VRF
# (flush, reflush) and an ACL_INSERT after a route walk (acl_walk, whose
# route class has an index end below SET_BITS, so it has no full-size run)
define checkers_test
TESTS += top_checkers_$(1)
top_checkers_$(1)_TOP   := tb_top_tests
top_checkers_$(1)_SRCS   = $$(TOP_TESTS_SRCS)
top_checkers_$(1)_FLAGS :=
top_checkers_$(1)_BUILD := top_tests
top_checkers_$(1)_ARGS  := +top_checkers +CHECKERS_CASE=$(1)
endef

define checkers_reduced_test
TESTS += top_checkers_$(1)_reduced
top_checkers_$(1)_reduced_TOP   := tb_top_tests
top_checkers_$(1)_reduced_SRCS   = $$(TOP_TESTS_SRCS)
top_checkers_$(1)_reduced_FLAGS  = $$(TOP_TESTS_REDUCED_FLAGS)
top_checkers_$(1)_reduced_BUILD  = $$(TOP_TESTS_REDUCED_BUILD)
top_checkers_$(1)_reduced_ARGS  := +top_checkers +CHECKERS_CASE=$(1)
endef

$(foreach case,flush reflush,$(eval $(call checkers_test,$(case))))
$(foreach case,flush reflush acl_walk,$(eval $(call checkers_reduced_test,$(case))))
