# Hard memory faults on the shared top-level builds, one case per plusarg.
# CI runs every case at the reduced size and the disabled and flush cases at
# full size; make regress runs the full-size churn.
#
# The full-size churn runs 100 operations and has a run limit of its own.
# While a stuck default entry stays in error, nearly every search of its VRF
# reports it and repair takes most of the maintenance cycles, so commands and
# the closing FLUSH_VRF run much longer than they would without the fault.
define hard_test
$(if $(4),TESTS += top_hard_$(1))
top_hard_$(1)_TOP   := tb_top_tests
top_hard_$(1)_SRCS   = $$(TOP_TESTS_SRCS)
top_hard_$(1)_FLAGS :=
top_hard_$(1)_BUILD := top_tests
top_hard_$(1)_ARGS  := +top_hard +CASE=$(1) $(2)

TESTS += top_hard_$(1)_reduced
top_hard_$(1)_reduced_TOP   := tb_top_tests
top_hard_$(1)_reduced_SRCS   = $$(TOP_TESTS_SRCS)
top_hard_$(1)_reduced_FLAGS  = $$(TOP_TESTS_REDUCED_FLAGS)
top_hard_$(1)_reduced_BUILD  = $$(TOP_TESTS_REDUCED_BUILD)
top_hard_$(1)_reduced_ARGS  := +top_hard +CASE=$(1) $(3)
endef

$(eval $(call hard_test,disabled,,,ci))
$(eval $(call hard_test,flush,,,ci))
$(eval $(call hard_test,churn,+OPS=100,+OPS=3000,))
top_hard_churn_TIMEOUT := 3600
