# Directed cases for the cover points, on the shared reduced build
define cover_test
TESTS += top_cover_$(1)
top_cover_$(1)_TOP   := tb_top_tests
top_cover_$(1)_SRCS   = $$(TOP_TESTS_SRCS)
top_cover_$(1)_FLAGS  = $$(TOP_TESTS_REDUCED_FLAGS)
top_cover_$(1)_BUILD  = $$(TOP_TESTS_REDUCED_BUILD)
top_cover_$(1)_ARGS  := +top_cover +CASE=$(1)
endef

COVER_CASES := status walk ecc reset

$(foreach case,$(COVER_CASES),$(eval $(call cover_test,$(case))))
