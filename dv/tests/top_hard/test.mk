# Hard memory faults on the shared top-level builds, one case per plusarg.
# CI runs every case at the reduced size and the disabled and flush cases at
# full size; make regress runs the full-size churn.
#
# The full-size churn runs 100 operations and has a run limit of its own. Its
# closing FLUSH_VRF is most of the run while a stuck default entry stays in
# error: nearly every search of that VRF reports it, repair takes most of the
# maintenance cycles, and the flush took 1.1 million cycles on seed 1 (bound
# about 20 million), 16 minutes of simulation on a loaded machine. The 400
# operations run before took 694,000 cycles ahead of the flush on seed 1,
# against 33,529 for these 100. On seed 2 repair is busy from the start and
# the flush nears its bound, which no run limit covers.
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
