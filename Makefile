# Witney-LPM build, test and sign-off targets

SHELL := /bin/bash
NPROC := $(shell nproc)

TOP      := wtn_top
FILELIST := rtl/wtn.f

FULL_PARAMS    :=
REDUCED_PARAMS := NUM_BANKS=2 SET_BITS=3 WAYS=2 V4_BITS=8 V6_BITS=8 \
                  VRF_BITS=2 NH_BITS=4 OVF_DEPTH=4 REPAIR_DEPTH=2 \
                  ACL_ID_BITS=2 RANGE_CHECKERS=2 ACL_OVF_DEPTH=4

# The pnr size of syn/config.mk
PNR_PARAMS     := NUM_BANKS=2 SET_BITS=9 VRF_BITS=9 OVF_DEPTH=16 ACL_OVF_DEPTH=4

# ACL units that the search path does not instantiate yet. lint and elab take
# each of them as a top of its own, at the full and the reduced size.
ACL_FILELIST       := rtl/wtn_acl.f
ACL_TOPS           :=
ACL_REDUCED_PARAMS := $(REDUCED_PARAMS)

# Test fragments
TESTS :=
include $(sort $(wildcard dv/unit/*/test.mk dv/tests/*/test.mk))

# Tests that make test (and so CI) leaves to make regress, to keep CI within
# its time. All but two have a cheaper sibling in make test:
# - top_smoke has a full-size build of its own, and CI runs top_smoke_reduced;
# - the full-size churn, floods, fills and hard-fault churn run for minutes
#   each; their reduced runs stay (the four-way fill has none);
# - the directed full-size walks; top_walk_chain and top_walk_chain_two_way
#   stay, on the same build, for every walk depth of every entry kind;
# - the full-size engines, compare and overflow unit runs, and the reduced
#   command, register and ACL unit runs, whose units CI runs at the other size;
# - the random full-size top-level tests on seeds 2 and 3 (SEED_TESTS);
# - every top-level test on the full-size build of dv/tests/top_tests
#   (FULL_TOP_TESTS), because that build for coverage costs about 45 CPU
#   minutes, and each but top_fill_v6l and top_copies_other_class_v6 runs
#   in CI on the reduced build (four-way entries need four ways); the
#   full-size walks keep a build of their own in CI for the cover points of
#   long walks;
# - the full-size ACL insert and delete benches, beside their reduced runs.
FULL_TOP_TESTS = $(foreach test,$(TESTS),$(if $(filter top_tests,$($(test)_BUILD)),$(test)))
REGRESS_ONLY := $(FULL_TOP_TESTS) acl_ins acl_del \
                top_smoke top_churn top_flood top_flood_defaults top_flood_scrub \
                top_fill_v4 top_fill_v6s top_fill_v6l top_fill_vrf top_hard_churn \
                top_walk_four_way top_walk_revisit top_walk_ecc top_walk_depth3 \
                top_walk_fail top_walk_exists top_walk_fail_reads \
                engines_full cmp_full ovf_full cmd_reduced csr_reduced \
                acl_hash_reduced acl_class_reduced acl_rule_reduced acl_ovf_reduced \
                acl_key_reduced $(SEED_TESTS)

# The long shared builds start first and the unit tests run beside them; the
# top-level runs that wait for those builds come last
LEAD_TESTS  := top_lookup top_walk_chain top_lookup_reduced
ORDER_ALL    = $(filter $(LEAD_TESTS),$(1)) $(filter-out $(LEAD_TESTS) top_%,$(1)) \
               $(filter-out $(LEAD_TESTS),$(filter top_%,$(1)))
TEST_ORDER  := $(call ORDER_ALL,$(filter-out $(REGRESS_ONLY),$(TESTS)))
REGRESS_ORDER := $(call ORDER_ALL,$(sort $(TESTS) $(REGRESS_ONLY)))

SELECTED_TESTS := $(if $(TESTS_ONLY),$(TESTS_ONLY),$(TEST_ORDER))
TEST_RESULTS   = $(addprefix $(TEST_OUT)/,$(addsuffix .result,$(SELECTED_TESTS)))
TEST_JOBS      ?= $(NPROC)
BUILD_JOBS     ?= $(if $(filter 1,$(words $(SELECTED_TESTS))),$(NPROC),4)
# Compilation units of a build, fixed so that a build made with other jobs
# (a mutant copy) compiles the same files and finds them in the compiler cache
BUILD_GROUPS   ?= 4
# A test may set a longer run limit of its own as <name>_TIMEOUT
RUN_TIMEOUT    ?= 900
BUILD_TIMEOUT  ?= 2400

TEST_RUN_ID    := $(shell date +%s%N)

# Every build product goes under BUILD_DIR, so several trees of work can share
# one checkout
BUILD_DIR      ?= build
TEST_OUT       := $(BUILD_DIR)/test

# make test COVERAGE=1 builds instrumented copies of the tests under a folder
# of their own, one data file per run, which make coverage merges
COVERAGE       ?= 0
COVERAGE_DIR   := $(BUILD_DIR)/coverage
ifeq ($(COVERAGE),1)
TEST_OUT       := $(COVERAGE_DIR)/test
endif

export BUILD_JOBS BUILD_GROUPS RUN_TIMEOUT BUILD_TIMEOUT TEST_RUN_ID BUILD_DIR TEST_OUT COVERAGE

# Tests and proofs known to fail: the first column of the table under
# "Failing tests" in doc/known_issues.rst. The tallies count them apart.
KNOWN_ISSUES := $(shell awk '/^Failing tests/ {on = 1} on && /^=/ {rule++; next} \
                  on && rule == 2 && /^[a-z]/ {print $$1} rule == 3 {exit}' doc/known_issues.rst)
export KNOWN_ISSUES

# Known issues that name no test (a name with a _TOP) and no proof. The
# tallies of make test and make formal count each as a failure.
PROOF_NAMES := $(basename $(notdir $(wildcard dv/formal/*/*.sby dv/formal/*/long/*.sby)))
KNOWN_ISSUES_UNMATCHED := $(strip $(foreach name,$(filter-out $(PROOF_NAMES),$(KNOWN_ISSUES)),\
                            $(if $($(name)_TOP),,$(name))))
export KNOWN_ISSUES_UNMATCHED

# Compiler cache shared by every test build, mutant copies included. Most of
# a build is the Verilator runtime and unchanged modules, so this pays off.
ifneq ($(shell command -v ccache),)
export OBJCACHE   ?= ccache
export CCACHE_DIR ?= $(CURDIR)/build/ccache
endif

.PHONY: all test regress coverage churn fill flood lint elab formal formal-long mutants budgets synth synth-units \
        synth-units-pnr synth-pnr pnr gatesim gate-netlist gate-rtl gate-smoke gate-reset gate-equiv \
        clean FORCE

all: lint elab test

# Simulation
test:
	@if [ -z "$(strip $(SELECTED_TESTS))" ]; then echo "no tests registered"; exit 1; fi
	@rm -f $(TEST_RESULTS)
	@$(MAKE) --no-print-directory -k -j$(TEST_JOBS) -Otarget $(TEST_RESULTS) || true
	@scripts/test_summary.sh $(SELECTED_TESTS)

$(TEST_OUT)/%.result: FORCE
	@TEST_TOP='$($*_TOP)' TEST_SRCS='$($*_SRCS)' TEST_FLAGS='$($*_FLAGS)' \
	  TEST_ARGS='$($*_ARGS)' TEST_BUILD='$($*_BUILD)' TEST_TIMEOUT='$($*_TIMEOUT)' \
	  scripts/run_test.sh $*

# Line and branch coverage of rtl/ and the cover points, merged over every
# test of make test COVERAGE=1. COVERAGE_REUSE=1 reports on the data of the
# run just made instead of running the tests again.
coverage:
	@status=0; \
	if [ "$(COVERAGE_REUSE)" != 1 ]; then \
	  $(MAKE) --no-print-directory test COVERAGE=1 || status=1; \
	fi; \
	python3 scripts/coverage.py --dir "$(COVERAGE_DIR)" --tests "$(SELECTED_TESTS)" || status=1; \
	exit $$status

# Every registered test, those of make test and those left to make regress
regress:
	@$(MAKE) --no-print-directory test TESTS_ONLY="$(REGRESS_ORDER)"

# Figures too long for CI: the 20,000-operation churn and the exact dense
# fills, one insert at a time. The churn takes about 13 minutes, and
# CHURN_TIMEOUT gives it room on a loaded machine.
CHURN_TIMEOUT ?= 3600
churn:
	@$(MAKE) --no-print-directory test TESTS_ONLY=top_churn_long RUN_TIMEOUT=$(CHURN_TIMEOUT)

fill:
	@$(MAKE) --no-print-directory test TESTS_ONLY="$(FILL_EXACT_TESTS)" RUN_TIMEOUT=1800

# The scrub pass at the reset rate under the memory-error flood, full size, on
# seeds 1 to 3 side by side
flood:
	@$(MAKE) --no-print-directory test TESTS_ONLY="top_flood_scrub_long top_flood_scrub_long_seed2 \
	  top_flood_scrub_long_seed3" RUN_TIMEOUT=3600 TEST_JOBS=3

# Static checks
# slang reads a test's top, sources and the flags it shares with Verilator
# (-G, -D, -I, +incdir+, +define+), so tests that agree on all three share one
# run. The first test of each such harness names the run, and the run lists
# every test it stands for.
empty :=
space := $(empty) $(empty)
LINT_TB_FLAGS = $(filter -G% -D% -I% +incdir+% +define+%,$($(1)_FLAGS))
lint_key       = $(subst $(space),^,$(strip $($(1)_TOP) | $(call LINT_TB_FLAGS,$(1)) | $($(1)_SRCS)))
LINT_TB_KEYS  :=
LINT_TB_TESTS :=
$(foreach test,$(TESTS),$(if $(filter $(call lint_key,$(test)),$(LINT_TB_KEYS)),,\
  $(eval LINT_TB_KEYS += $(call lint_key,$(test)))$(eval LINT_TB_TESTS += $(test))))
lint_sharing   = $(foreach test,$(TESTS),$(if $(filter $(call lint_key,$(1)),$(call lint_key,$(test))),$(test)))

lint:
	@status=0; \
	scripts/lint.sh $(TOP) $(FILELIST) $(REDUCED_PARAMS) || status=1; \
	for top in $(ACL_TOPS); do \
	  scripts/lint.sh $$top $(ACL_FILELIST) $(ACL_REDUCED_PARAMS) || status=1; \
	done; \
	$(MAKE) --no-print-directory -k -j$(NPROC) -Otarget $(addprefix lint-tb-,$(LINT_TB_TESTS)) \
	  || status=1; \
	echo "lint tb: $(words $(LINT_TB_TESTS)) slang runs for the $(words $(TESTS)) registered tests"; \
	exit $$status

lint-tb-%: FORCE
	@TEST_TOP='$($*_TOP)' TEST_SRCS='$($*_SRCS)' TEST_FLAGS='$($*_FLAGS)' \
	  LINT_SHARED='$(filter-out $*,$(call lint_sharing,$*))' scripts/lint_tb.sh $*

elab:
	@status=0; \
	scripts/elab.sh $(TOP) $(FILELIST) $(REDUCED_PARAMS) || status=1; \
	for top in $(ACL_TOPS); do \
	  scripts/elab.sh $$top $(ACL_FILELIST) $(ACL_REDUCED_PARAMS) || status=1; \
	done; \
	exit $$status

# SymbiYosys proofs at the reduced size, every dv/formal/*/*.sby, and the
# deeper ones in dv/formal/*/long, too long for CI
formal:
	@scripts/formal.sh

formal-long:
	@FORMAL_LONG=1 FORMAL_TIMEOUT=$${FORMAL_TIMEOUT:-3600} scripts/formal.sh

# Mutation testing
# Started in the C locale (CI's empty environment), Python would set LC_CTYPE
# for the copies' builds. The compiler cache keys on it, so they would miss
# every entry that make test left there.
mutants:
	@PYTHONCOERCECLOCALE=0 python3 scripts/mutants.py

# The boundary budgets of syn/constraint.sdc against the connections of
# wtn_top at the pnr size, whose units are laid out one by one
BUDGET_JSON := $(BUILD_DIR)/budgets/wtn_top.json
budgets:
	@mkdir -p $(dir $(BUDGET_JSON))
	@yosys -q -l $(dir $(BUDGET_JSON))yosys.log -p "read_verilog -defer -Irtl \
	  $(filter %.v,$(shell cat $(FILELIST))); hierarchy -top $(TOP) \
	  $(foreach p,$(PNR_PARAMS),-chparam $(subst =, ,$(p))); proc $(TOP); opt_clean $(TOP); \
	  select $(TOP); write_json -selected $(BUDGET_JSON)" >/dev/null || \
	  { echo "FAIL  budgets: Yosys could not read wtn_top, see $(dir $(BUDGET_JSON))yosys.log"; exit 1; }
	@python3 scripts/budget_check.py syn/constraint.sdc $(BUDGET_JSON)

# ASAP7 synthesis and timing, outside CI: the whole design at full size (about
# an hour and 7.6 GB on two cores), the generic cell count of every unit, and
# the make pnr size whole. SYNTH_UNITS="wtn_cmp ..." times units alone at full size.
synth:
	@scripts/synth.sh $(SYNTH_UNITS)

synth-units:
	@scripts/synth_units.sh

synth-units-pnr:
	@UNIT_SIZE=pnr UNIT_PARAMS="$(PNR_PARAMS)" scripts/synth_units.sh

synth-pnr:
	@WTN_SIZE=pnr scripts/synth.sh

# Layout of every unit at the pnr size, then the sign-off figures of all
# thirteen, so a unit without a layout fails the report. PNR_UNITS picks the
# units to lay out and PNR_JOBS how many run side by side, each on
# PNR_CORES cores. The machine is shared, so each layout waits for
# PNR_MEMORY_FREE bytes of available memory and every process of it is
# capped at PNR_MEMORY_CAP.
PNR_ALL_UNITS   := wtn_sched wtn_bank wtn_cmd wtn_arb wtn_slot_pipe wtn_ecc wtn_csr \
                   wtn_del wtn_key wtn_cmp wtn_ins wtn_ovf wtn_acl_ovf
PNR_UNITS       ?= $(PNR_ALL_UNITS)
PNR_JOBS        ?= 1
PNR_CORES       ?= $(shell echo $$(( $(NPROC) / $(PNR_JOBS) > 0 ? $(NPROC) / $(PNR_JOBS) : 1 )))
PNR_WORK        ?= $(abspath $(BUILD_DIR))/pnr
PNR_MEMORY_CAP  ?= 12884901888
PNR_MEMORY_FREE ?= 12884901888
# The flow's own makefile breaks under -j, so it runs outside our jobserver
PNR_FLOW         = env MAKEFLAGS= $(MAKE) --no-print-directory -C $(FLOW_HOME) \
                   DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(PNR_WORK) \
                   WTN_SIZE=pnr NUM_CORES=$(PNR_CORES)

pnr:
	@if [ ! -f "$(FLOW_HOME)/Makefile" ]; then \
	  echo "FAIL  pnr: FLOW_HOME does not point at the OpenROAD flow scripts"; exit 1; fi
	@mkdir -p $(PNR_WORK)
	@rm -rf $(PNR_WORK)/.start
	@$(MAKE) --no-print-directory -k -j$(PNR_JOBS) $(addprefix pnr-unit-,$(PNR_UNITS)) || true
	@python3 scripts/pnr_report.py --work $(PNR_WORK) $(addprefix pnr_,$(PNR_ALL_UNITS))

# One unit from synthesis to the final report. Units of a parallel run start
# their layouts one minute apart, so the memory check sees the first one
# running before the next one starts.
pnr-unit-%: FORCE
	@log=$(PNR_WORK)/pnr_$*-flow.log; \
	TMPDIR=/tmp prlimit --as=$(PNR_MEMORY_CAP) $(PNR_FLOW) WTN_UNIT=$* synth >$$log 2>&1 || \
	  { echo "FAIL  pnr: synthesis of $* stopped, see $$log"; exit 1; }; \
	until [ $$(awk '/MemAvailable/ {print $$2 * 1024}' /proc/meminfo) -ge $(PNR_MEMORY_FREE) ] && \
	  mkdir $(PNR_WORK)/.start 2>/dev/null; do sleep 20; done; \
	( sleep 60; rmdir $(PNR_WORK)/.start ) >/dev/null 2>&1 & \
	echo "layout of $* started $$(date -u '+%F %T')" >>$$log; \
	TMPDIR=/tmp prlimit --as=$(PNR_MEMORY_CAP) $(PNR_FLOW) WTN_UNIT=$* finish >>$$log 2>&1; \
	status=$$?; \
	echo "layout of $* ended $$(date -u '+%F %T')" >>$$log; \
	if [ $$status -ne 0 ]; then echo "FAIL  pnr: the flow stopped on $*, see $$log"; exit 1; fi

# Gate-level check, outside CI: top_smoke at the pnr size on the RTL as
# synthesis reads it and on the netlist of make synth-pnr, with the macro
# models in place of rtl/, then the netlist from unknown state in Icarus
GATE_NETLIST ?= $(abspath $(BUILD_DIR))/synth/results/asap7/wtn/pnr/1_2_yosys.v
GATE_PARAMS  ?= $(PNR_PARAMS)
GATE_OUT     := $(BUILD_DIR)/gate
GATE_CELLS    = $(sort $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v)) \
                $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
GATE_MACROS   = $(sort $(wildcard dv/fakeram/*.v))
GATE_MODELS   = $(GATE_NETLIST) $(GATE_CELLS) $(GATE_MACROS)
GATE_PORTS    = $(filter VRF_BITS=% V6_BITS=% NH_BITS=%,$(GATE_PARAMS))

# Verilator runs the UDP flops of the platform's cell models as blocking
# updates, so a flop fed straight from another flop can take the new value on
# the same edge. gate-smoke simulates the netlist with each cell replaced by
# its Liberty function instead. Icarus runs the UDPs as it should, so
# gate-reset keeps the platform's models.
GATE_MODEL := $(GATE_OUT)/wtn_top_cells.v

# The netlist's wtn_top has its parameters bound, so the testbench's
# parameter overrides find nothing there
GATE_VERILATOR_FLAGS := -Wno-PINNOTFOUND

# A netlist of over 100,000 cell instances builds and runs for far longer
# than the RTL
GATE_TIMEOUT ?= 7200

gatesim:
	@$(MAKE) --no-print-directory -k gate-rtl gate-smoke gate-reset

gate-netlist:
	@if [ ! -f "$(GATE_NETLIST)" ]; then \
	  echo "FAIL  gatesim: no netlist at $(GATE_NETLIST)"; exit 1; fi
	@mkdir -p $(GATE_OUT)

gate-smoke: gate-netlist
	@scripts/gate_model.sh $(GATE_NETLIST) $(GATE_MODEL)
	@TEST_TOP=tb_top_smoke \
	  TEST_SRCS="$(GATE_MODEL) $(GATE_MACROS) dv/gate/wtn_gate_backdoor.sv dv/tests/top_smoke/tb_top_smoke.sv" \
	  TEST_FLAGS="-DWTN_GATE $(addprefix -G,$(GATE_PARAMS)) $(GATE_VERILATOR_FLAGS)" \
	  TEST_OUT=$(GATE_OUT) BUILD_TIMEOUT=$(GATE_TIMEOUT) RUN_TIMEOUT=$(GATE_TIMEOUT) \
	  scripts/run_test.sh gate_smoke
	@grep -q '^PASS' $(GATE_OUT)/gate_smoke.result

gate-reset: gate-netlist
	@if iverilog -g2012 -o $(GATE_OUT)/gate_reset.vvp -s tb_gate_reset \
	    $(addprefix -Ptb_gate_reset.,$(GATE_PORTS)) $(GATE_MODELS) dv/gate/tb_gate_reset.sv \
	    >$(GATE_OUT)/gate_reset.log 2>&1 && \
	  timeout $(GATE_TIMEOUT) vvp -n $(GATE_OUT)/gate_reset.vvp >>$(GATE_OUT)/gate_reset.log 2>&1 && \
	  grep -q 'TEST PASSED' $(GATE_OUT)/gate_reset.log && \
	  ! grep -q 'TEST FAILED\|ERROR' $(GATE_OUT)/gate_reset.log; then \
	  echo "PASS  gate_reset                   $$(grep '^reset' $(GATE_OUT)/gate_reset.log)"; \
	else \
	  echo "FAIL  gate_reset                   see $(GATE_OUT)/gate_reset.log"; exit 1; \
	fi

# tb_top_smoke on the RTL as the Yosys frontend reads it for synthesis, to
# catch a construct that it and Verilator read differently
gate-rtl:
	@mkdir -p $(GATE_OUT)
	@scripts/gate_rtl.sh $(GATE_OUT)/wtn_top_yosys.v $(GATE_PARAMS)
	@TEST_TOP=tb_top_smoke \
	  TEST_SRCS="$(GATE_OUT)/wtn_top_yosys.v $(GATE_MACROS) dv/gate/wtn_gate_backdoor.sv dv/tests/top_smoke/tb_top_smoke.sv" \
	  TEST_FLAGS="-DWTN_GATE $(addprefix -G,$(GATE_PARAMS)) $(GATE_VERILATOR_FLAGS)" \
	  TEST_OUT=$(GATE_OUT) scripts/run_test.sh gate_rtl
	@grep -q '^PASS' $(GATE_OUT)/gate_rtl.result

# Sequential equivalence (yosys-abc dsec) of the netlist and the RTL as
# synthesis reads it, outside make gatesim
gate-equiv: gate-netlist
	@EQUIV_TIMEOUT=$(GATE_TIMEOUT) scripts/gate_equiv.sh $(GATE_NETLIST) $(GATE_OUT)/equiv $(GATE_PARAMS)

clean:
	rm -rf $(BUILD_DIR)

FORCE:
