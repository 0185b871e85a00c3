# Witney-LPM build, test and sign-off targets

SHELL := /bin/bash
NPROC := $(shell nproc)

TOP      := wtn_top
FILELIST := rtl/wtn.f

FULL_PARAMS    :=
REDUCED_PARAMS := NUM_BANKS=2 SET_BITS=3 WAYS=2 V4_BITS=8 V6_BITS=8 \
                  VRF_BITS=2 NH_BITS=4 OVF_DEPTH=4 REPAIR_DEPTH=2

# Test fragments
TESTS :=
include $(sort $(wildcard dv/unit/*/test.mk dv/tests/*/test.mk))

# The long shared builds start first and the unit tests run beside them; the
# top-level runs that wait for those builds come last
LEAD_TESTS  := top_lookup top_lookup_reduced top_smoke
TEST_ORDER  := $(filter $(LEAD_TESTS),$(TESTS)) $(filter-out $(LEAD_TESTS) top_%,$(TESTS)) \
               $(filter-out $(LEAD_TESTS),$(filter top_%,$(TESTS)))

SELECTED_TESTS := $(if $(TESTS_ONLY),$(TESTS_ONLY),$(TEST_ORDER))
TEST_RESULTS   = $(addprefix $(TEST_OUT)/,$(addsuffix .result,$(SELECTED_TESTS)))
TEST_JOBS      ?= $(NPROC)
BUILD_JOBS     ?= $(if $(filter 1,$(words $(SELECTED_TESTS))),$(NPROC),4)
RUN_TIMEOUT    ?= 900
BUILD_TIMEOUT  ?= 2400

TEST_RUN_ID    := $(shell date +%s%N)

# Every build product goes under BUILD_DIR, so several trees of work can share
# one checkout
BUILD_DIR      ?= build
TEST_OUT       := $(BUILD_DIR)/test

export BUILD_JOBS RUN_TIMEOUT BUILD_TIMEOUT TEST_RUN_ID BUILD_DIR TEST_OUT

# Compiler cache shared by every test build, mutant copies included. Most of
# a build is the Verilator runtime and unchanged modules, so this pays off.
ifneq ($(shell command -v ccache),)
export OBJCACHE   ?= ccache
export CCACHE_DIR ?= $(CURDIR)/build/ccache
endif

.PHONY: all test churn fill flood lint elab formal formal-long mutants synth synth-units synth-pnr clean FORCE

all: lint elab test

# Simulation
test:
	@if [ -z "$(strip $(SELECTED_TESTS))" ]; then echo "no tests registered"; exit 1; fi
	@rm -f $(TEST_RESULTS)
	@$(MAKE) --no-print-directory -k -j$(TEST_JOBS) -Otarget $(TEST_RESULTS) || true
	@scripts/test_summary.sh $(SELECTED_TESTS)

$(TEST_OUT)/%.result: FORCE
	@TEST_TOP='$($*_TOP)' TEST_SRCS='$($*_SRCS)' TEST_FLAGS='$($*_FLAGS)' \
	  TEST_ARGS='$($*_ARGS)' TEST_BUILD='$($*_BUILD)' scripts/run_test.sh $*

# Figures too long for CI: the 20,000-operation churn and the exact dense
# fills, one insert at a time
churn:
	@$(MAKE) --no-print-directory test TESTS_ONLY=top_churn_long RUN_TIMEOUT=3600

fill:
	@$(MAKE) --no-print-directory test TESTS_ONLY="$(FILL_EXACT_TESTS)" RUN_TIMEOUT=1800

# The scrub pass at the reset rate under the memory-error flood, full size
flood:
	@$(MAKE) --no-print-directory test TESTS_ONLY=top_flood_scrub_long RUN_TIMEOUT=3600

# Static checks
lint:
	@status=0; \
	scripts/lint.sh $(TOP) $(FILELIST) $(REDUCED_PARAMS) || status=1; \
	$(MAKE) --no-print-directory -k -j$(NPROC) -Otarget $(addprefix lint-tb-,$(TESTS)) \
	  || status=1; \
	exit $$status

lint-tb-%: FORCE
	@TEST_TOP='$($*_TOP)' TEST_SRCS='$($*_SRCS)' TEST_FLAGS='$($*_FLAGS)' \
	  scripts/lint_tb.sh $*

elab:
	@scripts/elab.sh $(TOP) $(FILELIST) $(REDUCED_PARAMS)

# SymbiYosys proofs at the reduced size, every dv/formal/*/*.sby, and the
# deeper ones in dv/formal/*/long, too long for CI
formal:
	@scripts/formal.sh

formal-long:
	@FORMAL_LONG=1 FORMAL_TIMEOUT=$${FORMAL_TIMEOUT:-3600} scripts/formal.sh

# Mutation testing
mutants:
	@python3 scripts/mutants.py

# ASAP7 synthesis and timing, outside CI: the full size unit by unit, the
# generic cell count of every unit, and the make pnr size whole
synth:
	@scripts/synth.sh

synth-units:
	@scripts/synth_units.sh

synth-pnr:
	@WTN_SIZE=pnr scripts/synth.sh

clean:
	rm -rf $(BUILD_DIR)

FORCE:
