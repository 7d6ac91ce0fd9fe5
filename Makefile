# Mangaia-ISL build

SHELL := bash
.SHELLFLAGS := -eu -o pipefail -c
.DEFAULT_GOAL := all

BUILD := build
JOBS ?= $(shell nproc)
# Jobs of a long run, whose tests each take up to two hours
LONG_JOBS ?= 2
FLOW_HOME ?= /opt/orfs/flow
PLATFORM_DIR ?= $(FLOW_HOME)/platforms/asap7

# Shipped builds
BUILDS := large small
TOP := mg_modem
FLIST_large := rtl/mg_large.f
FLIST_small := rtl/mg_small.f

# Memory macros, black boxes to synthesis
MACROS := $(basename $(notdir $(wildcard rtl/common/macro_models/fake*.sv)))

# Slow-corner standard cells
LIB_DIR := $(PLATFORM_DIR)/lib/NLDM
SLOW_LIBS := $(LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
             $(LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
             $(LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
             $(LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
             $(LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz

# Fast-corner standard cells, for the removal check of the reset release
FAST_LIBS := $(LIB_DIR)/asap7sc7p5t_SEQ_RVT_FF_nldm_220123.lib \
             $(LIB_DIR)/asap7sc7p5t_INVBUF_RVT_FF_nldm_220122.lib.gz \
             $(LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_FF_nldm_211120.lib.gz \
             $(LIB_DIR)/asap7sc7p5t_AO_RVT_FF_nldm_211120.lib.gz \
             $(LIB_DIR)/asap7sc7p5t_OA_RVT_FF_nldm_211120.lib.gz

# Layout views and wire values of the platform
LEF_DIR := $(PLATFORM_DIR)/lef
LEFS := $(LEF_DIR)/asap7_tech_1x_201209.lef $(LEF_DIR)/asap7sc7p5t_28_R_1x_220121a.lef \
        $(MACROS:%=$(LEF_DIR)/%.lef)
WIRE_RC := $(PLATFORM_DIR)/setRC.tcl

# Memory macro timing views, and the cells the platform bars
MACRO_LIBS := $(MACROS:%=$(LIB_DIR)/%.lib)
DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

# Constraints for the top and for each unit alone
SDC := syn/mg_modem.sdc

# Units, and the sources of one unit alone
UNITS := ldd tx dfe acq trk dmp cs arq mac buf host
unit_sources = rtl/mg_pkg.sv $(filter-out +%,$(shell cat rtl/common/common.f $(wildcard rtl/$(1)/$(1).f)))

# Voted register that synthesis must keep in three copies, and the units
# whose state registers are voted. Each voted register of a unit is named by
# its instance, and the check fails if one of them has no voted bits. In a
# complete unit no flip-flop may sit outside the voted copies.
TMR_WIDTH := 8
TMR_SOURCES := rtl/common/mg_tmr_copy.sv rtl/common/mg_tmr_reg.sv dv/common/mg_tmr_survival.sv
TMR_UNITS := arq mac
TMR_REGISTERS_arq := u_edge u_tx.u_state u_tx.u_seq_table u_tx.u_exp_table u_rx.u_state \
                     u_rx.u_rx_table u_rx.u_exp_table u_rx.u_release u_xfer.u_ops u_xfer.u_lengths \
                     u_xfer.u_issue u_xfer.u_request
TMR_REGISTERS_mac := u_state u_cfg u_outputs u_turn.u_state u_turn.u_words_out.u_state \
                     u_turn.u_track.u_state u_rate.u_state u_words.u_collect u_words.u_airtime \
                     u_ladder.u_state
TMR_COMPLETE := arq mac

# The one exception in a complete unit: the first stage of the upset gathering
# (mg_tmr_gather) holds each register's mismatch for one clock and is not
# voted. It holds no link or session state, and an upset in it can only add
# or lose one count of TMR_UPSET. The stage after it is voted.
TMR_EXCUSED := *u_tmr_gather.mismatch_q*

# Each dv/<area>/tests.mk adds its test names to TESTS and sets, per name,
# _TOP and _FILES, and where needed _PRE (run first), _ARGS (plusargs),
# _SEEDS (1 unless set) and _RANDOM_INIT (modules that start from random
# values drawn from the seed). A test in KNOWN_FAILING still runs, and its
# failure is reported but does not fail the target; doc/known_issues.rst
# gives the reason for each. Every other failing test fails the target,
# long forms included, so each known failure is listed by its own name.
TESTS :=
TOP_TESTS :=
KNOWN_FAILING := phy_rx_leadin_cut_tracking_long top_large_errors top_small_reneg_ladder top_small_e2e_control_hits
include tools/tools.mk
include $(sort $(wildcard dv/*/tests.mk))

RUN_TESTS := $(or $(T),$(TESTS))
MODELS := $(wildcard model/*.m)

.PHONY: all lint test test-summary elab model formal formal-summary mutants format clean tmr-check synth-unit synth pnr pnr-units pnr-netlists \
        coverage coverage-top coverage-report ci ci-coverage ci-mutants ci-formal-faults job-seconds formal-faults \
        pnr-table timing-endpoints timing-voted

all: lint test elab

# Lint each build with Verilator and slang
lint: $(BUILDS:%=lint-%)

lint-%:
	@echo "lint $*: verilator"
	verilator --lint-only -Wall rtl/lint/verilator.vlt -f $(FLIST_$*) --top-module $(TOP)
	@echo "lint $*: slang"
	slang -q -Werror -f $(FLIST_$*) --top $(TOP)

# Expected processor seconds of each job of a parallel run, by target name.
# make starts jobs in the order they are named, so the longest go first and
# the short ones fill the cores at the end. A job with no entry goes first,
# because it may be long. make job-seconds writes the file from a run. It
# stays outside dv/ so that writing it leaves the test logs newer than the
# sources for the coverage report.
JOB_SECONDS := .ci/job_seconds.txt
longest_first = $(shell printf '%s\n' $(1) | awk -v table=$(JOB_SECONDS) \
  'BEGIN { while ((getline line < table) > 0) { split(line, field, " "); seconds[field[1]] = field[2] } } \
   { print ($$1 in seconds ? seconds[$$1] : 1000000), NR, $$1 }' | sort -k1,1nr -k2,2n | cut -d' ' -f3)

# Run the tests in parallel, longest first and one line each, then the totals
test:
	@[ -n "$(RUN_TESTS)" ] || { echo "no tests declared"; exit 1; }
	@$(MAKE) --no-print-directory -j$(JOBS) $(call longest_first,$(RUN_TESTS:%=test-run-%))
	@$(MAKE) --no-print-directory test-summary

test-summary:
	@passed=0; failed=0; known=""; \
	for name in $(RUN_TESTS); do \
	  if [ "$$(cat $(BUILD)/$$name/status 2>/dev/null)" = PASS ]; then \
	    passed=$$((passed + 1)); \
	    case " $(KNOWN_FAILING) " in *" $$name "*) \
	      echo "note: $$name passes, take it off the known-failing list";; esac; \
	  else \
	    case " $(KNOWN_FAILING) " in \
	      *" $$name "*) known="$$known $$name";; \
	      *) failed=$$((failed + 1)); echo "FAIL $$name, see $(BUILD)/$$name";; \
	    esac; \
	  fi; \
	done; \
	[ -z "$$known" ] || echo "known failing (doc/known_issues.rst):$$known"; \
	echo "$$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]

# Each test's declaration, for the simulator and for the coverage runs. A
# test's _TIMEOUT sets its wall-clock limit per seed, and TEST_TIMEOUT the
# limit of those that set none.
TEST_RULES := test-run-% coverage-model-% coverage-run-%
$(TEST_RULES): export TEST_NAME = $*
$(TEST_RULES): export TEST_TOP = $($*_TOP)
$(TEST_RULES): export TEST_FILES = $($*_FILES)
$(TEST_RULES): export TEST_PRE = $($*_PRE)
$(TEST_RULES): export TEST_ARGS = $($*_ARGS)
$(TEST_RULES): export TEST_SEEDS = $($*_SEEDS)
$(TEST_RULES): export TEST_RANDOM_INIT = $($*_RANDOM_INIT)
$(TEST_RULES): export TEST_LIMIT = $(or $($*_TIMEOUT),$(TEST_TIMEOUT),1800)
test-run-%: export TEST_DIR = $(BUILD)/$*
test-run-%: export TEST_STOP = $(STOP_AT_FAILURE)
test-run-%:
	@$(SIM_TEST)

# Line and branch coverage of the RTL from the unit tests. Each test runs as
# declared, with the coverage runner in place of the simulator, so give it a
# build folder of its own: make coverage BUILD=build/cov. One model is built
# for each testbench and file list, and the tests that share it run once it
# is built. The report and the annotated sources go to $(BUILD)/coverage/. A
# test that does not build or pass counts nothing and fails the target,
# unless it is known to fail.
#
# The cover points of doc/test_plan.rst are checked too. Those of the tests
# run here come from their coverage files. The two-modem tests run only in
# make test, so theirs are read from the passing logs that make test left in
# COVERAGE_RESULTS, provided those logs are newer than every source. Any
# other cover point is reported as not run, and only a missed one fails.
# make coverage-top runs the two-modem tests under the coverage simulator as
# well. A unit test that cannot run under the coverage simulator is named in
# the exclusions as test:NAME with its reason, and is left out.
COVERAGE_DIR = $(BUILD)/coverage
COVERAGE_GOAL := 90
COVERAGE_EXCLUSIONS := dv/coverage/exclusions.txt
COVERAGE_SKIPPED := $(shell sed -n 's/^test:\([^ ]*\) .*/\1/p' $(COVERAGE_EXCLUSIONS))
COVERAGE_TESTS ?= $(or $(T),$(filter-out top_% $(COVERAGE_SKIPPED),$(TESTS)))
COVERAGE_PLAN := doc/test_plan.rst
COVERAGE_RESULTS ?= build

# Name each model by the first declared test of its testbench and file list
EMPTY :=
SPACE := $(EMPTY) $(EMPTY)
coverage_key = $(subst $(SPACE),+,$(strip $($(1)_TOP) $($(1)_FILES)))
$(foreach test,$(TESTS) $(TOP_TESTS) $(LONG_TESTS) $(PERIPHERY_TESTS),$(if $(COVERAGE_FIRST_$(call coverage_key,$(test))),,\
  $(eval COVERAGE_FIRST_$(call coverage_key,$(test)) := $(test))))
coverage_model = $(COVERAGE_FIRST_$(call coverage_key,$(1)))
COVERAGE_MODELS = $(sort $(foreach test,$(COVERAGE_TESTS),$(call coverage_model,$(test))))
COVERAGE_JOBS = $(call longest_first,$(BUILDS:%=coverage-design-%) $(COVERAGE_MODELS:%=coverage-model-%) \
  $(COVERAGE_TESTS:%=coverage-run-%))

coverage:
	@rm -rf $(COVERAGE_DIR) && mkdir -p $(COVERAGE_DIR)
	@started=$$SECONDS; status=0; \
	$(MAKE) --no-print-directory -k -j$(JOBS) $(COVERAGE_JOBS) || status=1; \
	$(MAKE) --no-print-directory coverage-report COVERAGE_TESTS='$(COVERAGE_TESTS)' || status=1; \
	echo "Run time: $$((SECONDS - started)) s on $(JOBS) jobs" | tee -a $(COVERAGE_DIR)/coverage.txt; \
	exit $$status

# The same with the two-modem tests of make test, and any long forms named
# in COVERAGE_LONG, outside CI because it is slow. T narrows it to the tests
# named. The two-modem model is about 70 MB of C++, and the testbench's
# initial block becomes one function of 14 MB, which gcc did not finish in
# six minutes at -O1. The testbenches are therefore not instrumented, the
# C++ is compiled without optimization, and each model's compile takes the
# free slots of the pool.
COVERAGE_LONG ?=
COVERAGE_TOP_CONTROL := dv/coverage/testbench.vlt
COVERAGE_TOP_COMPILE := OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O1
coverage-top:
	@$(MAKE) --no-print-directory coverage \
	  COVERAGE_TESTS='$(or $(T),$(filter-out $(COVERAGE_SKIPPED),$(TESTS)) $(TOP_TESTS) $(COVERAGE_LONG))' \
	  COVERAGE_CONTROL='$(COVERAGE_TOP_CONTROL)' COVERAGE_COMPILE='$(COVERAGE_TOP_COMPILE)'

# Report again from the last run, after a change of the exclusions
coverage-report:
	@$(call coverage_report,$(COVERAGE_DIR),$(BUILD),$(COVERAGE_EXCLUSIONS),$(COVERAGE_GOAL),$(COVERAGE_TESTS),$(KNOWN_FAILING),$(COVERAGE_PLAN),$(COVERAGE_RESULTS),$(sort $(TESTS) $(TOP_TESTS) $(LONG_TESTS) $(PERIPHERY_TESTS)))

coverage-design-%:
	@$(call coverage_design,$(COVERAGE_DIR),$*,$(FLIST_$*),$(TOP))

coverage-model-%: export TEST_DIR = $(BUILD)/$*
coverage-model-%:
	+@$(call coverage_test,build,$(COVERAGE_DIR))

# A test runs once the model of its testbench is built
coverage-run-%: export TEST_DIR = $(BUILD)/$*
.SECONDEXPANSION:
coverage-run-%: | coverage-model-$$(call coverage_model,$$*)
	@$(call coverage_test,run,$(COVERAGE_DIR))

# Read each build as synthesis does, then check the voted registers
elab: $(BUILDS:%=elab-%) tmr-check

elab-%:
	@echo "elab $*"
	$(call elab_design,$(FLIST_$*),$(TOP))

TMR_CHECKS := tmr-check-survival $(foreach build,$(BUILDS),$(TMR_UNITS:%=tmr-check-$(build)-%))
tmr-check: $(TMR_CHECKS)

tmr-check-survival:
	$(call tmr_check,$(BUILD)/tmr_check/survival,mg_tmr_survival,$(TMR_WIDTH),$(SLOW_LIBS),$(TMR_SOURCES))

# Each unit alone in each build, such as tmr-check-small-arq, with the
# defines of that build. A unit without its file list fails.
tmr-check-%: TMR_BUILD = $(firstword $(subst -, ,$*))
tmr-check-%: TMR_UNIT = $(patsubst $(TMR_BUILD)-%,%,$*)
tmr-check-%:
	@[ -n "$(filter $(TMR_BUILD),$(BUILDS))" ] || { echo "tmr check: $* names no build, use tmr-check-<build>-<unit>"; exit 1; }
	@[ -f rtl/$(TMR_UNIT)/$(TMR_UNIT).f ] || { echo "tmr check: rtl/$(TMR_UNIT)/$(TMR_UNIT).f is missing, so mg_$(TMR_UNIT) is not checked"; exit 1; }
	$(call tmr_check,$(BUILD)/tmr_check/$(TMR_BUILD)/$(TMR_UNIT),mg_$(TMR_UNIT),0,$(SLOW_LIBS) $(MACRO_LIBS),\
	  $(call unit_sources,$(TMR_UNIT)),$(TMR_REGISTERS_$(TMR_UNIT)),$(filter $(TMR_UNIT),$(TMR_COMPLETE)),$(TMR_EXCUSED),\
	  $(if $(FLIST_$(TMR_BUILD)),$(call build_defines,$(TMR_BUILD))))

# Synthesize one unit of the large build alone: make synth-unit U=dmp
synth-unit:
	@[ -f rtl/$(U)/$(U).f ] || { echo "name a unit with a file list, such as U=dmp"; exit 1; }
	@$(MAKE) --no-print-directory synth-run-large.mg_$(U)
	@cat $(BUILD)/synth/large/mg_$(U)/report.txt

# Synthesize the full design of each build at the slow corner with the memory
# macros, into build/synth/<build>/<top>/. A top whose layout estimate misses
# the clock fails the target, and so does the full design when the recovery
# (slow corner) or removal (fast corner) slack of its reset synchronizer is
# negative or missing.
SYNTH_TOPS := $(TOP)
SYNTH_JOBS ?= 4
SYNTH_THREADS ?= $(if $(filter $(TOP),$(SYNTH_TOPS)),4,2)

synth:
	@rm -f $(foreach build,$(BUILDS),$(SYNTH_TOPS:%=$(BUILD)/synth/$(build)/%/row.txt))
	@$(MAKE) --no-print-directory -k -j$(SYNTH_JOBS) \
	  $(foreach build,$(BUILDS),$(SYNTH_TOPS:%=synth-run-$(build).%)) || true
	@failed=0; \
	for build in $(BUILDS); do \
	  summary=$(BUILD)/synth/$$build/summary.txt; \
	  printf '%-10s %9s %9s %9s %9s %8s %9s %6s\n' top estimate netlist recovery removal cells registers macros > $$summary; \
	  for top in $(SYNTH_TOPS); do \
	    row=$(BUILD)/synth/$$build/$$top/row.txt; slack=; recovery=; removal=; \
	    [ -f $$row ] && read -r name slack netlist recovery removal rest < $$row; \
	    if ! [[ "$$slack" =~ ^-?[0-9]+$$ ]]; then \
	      echo "FAIL synth $$build $$top: no report"; failed=$$((failed + 1)); continue; \
	    fi; \
	    cat $$row >> $$summary; \
	    if [[ $$slack == -* ]]; then \
	      echo "FAIL synth $$build $$top: the estimate misses the clock by $${slack#-} ps"; \
	      failed=$$((failed + 1)); \
	    fi; \
	    [ $$top = $(TOP) ] || continue; \
	    for check in "recovery $$recovery" "removal $$removal"; do \
	      set -- $$check; \
	      if ! [[ "$$2" =~ ^-?[0-9]+$$ ]]; then \
	        echo "FAIL synth $$build $$top: no $$1 slack of the reset synchronizer"; failed=$$((failed + 1)); \
	      elif [[ $$2 == -* ]]; then \
	        echo "FAIL synth $$build $$top: the reset release misses $$1 by $${2#-} ps"; failed=$$((failed + 1)); \
	      fi; \
	    done; \
	  done; \
	  echo "synth $$build, slack in ps ($$summary):"; \
	  cat $$summary; \
	done; \
	[ $$failed -eq 0 ]

# Defines of a build, and the sources of the top or of one unit alone
build_defines = $(if $(FLIST_$(1)),$(patsubst +define+%,%,$(filter +define+%,$(file <$(FLIST_$(1))))))
top_sources = $(if $(filter $(TOP),$(2)),$(FLIST_$(1)),rtl/mg_pkg.sv rtl/common/common.f rtl/$(2:mg_%=%)/$(2:mg_%=%).f)

synth-run-%: SYNTH_BUILD = $(basename $*)
synth-run-%: SYNTH_TOP = $(patsubst .%,%,$(suffix $*))
synth-run-%: SYNTH_DIR = $(BUILD)/synth/$(SYNTH_BUILD)/$(SYNTH_TOP)
synth-run-%:
	@echo "synth $(SYNTH_BUILD) $(SYNTH_TOP)"
	@$(call synth_top,$(SYNTH_TOP),$(SYNTH_DIR),$(SDC),$(SLOW_LIBS),$(MACRO_LIBS),$(DONT_USE),\
	  $(call build_defines,$(SYNTH_BUILD)),$(call top_sources,$(SYNTH_BUILD),$(SYNTH_TOP)),\
	  $(SYNTH_THREADS),$(FAST_LIBS),$(LEFS),$(WIRE_RC)) || { echo "FAIL synth $(SYNTH_BUILD) $(SYNTH_TOP)"; exit 1; }

# Lay out every unit of both builds, outside CI, each synthesized alone and
# laid out from one configuration, one unit at a time. A unit that passes
# keeps its final layout and drops the layouts of the steps before it, which
# for all 22 units would take over 50 GB. PNR_BUILDS and
# PNR_TOPS narrow the run, as in make pnr PNR_BUILDS=small PNR_TOPS=mg_cs. A unit passes when every net is
# routed with no DRC violation, setup, hold, recovery and removal are met at
# both corners, and its routed netlist is proved equal to its RTL.
# syn/pnr_result.py reads the reports and fails on a missing one, and make
# pnr-table prints the table of every unit laid out.
PNR_BUILDS ?= $(BUILDS)
ifneq ($(filter command line environment,$(origin PNR_BUILD)),)
  $(error PNR_BUILD is not read, name the builds with PNR_BUILDS)
endif
ifneq ($(filter command line environment,$(origin PNR_TOP)),)
  $(error PNR_TOP is not read, name the units with PNR_TOPS)
endif
# Every unit is named whether or not its file list exists, so that a missing
# list fails its layout instead of leaving the unit out.
PNR_TOPS ?= $(UNITS:%=mg_%)
EQUIV_WALL ?= 3600

pnr:
	@mkdir -p $(BUILD)/pnr; \
	if [ -n "$(PNR_NETLISTS)" ]; then \
	  echo "pnr: the netlist runs go on beside the layouts, see $(BUILD)/pnr/netlists.log"; \
	  $(MAKE) --no-print-directory pnr-netlists > $(BUILD)/pnr/netlists.log 2>&1 & netlists=$$!; \
	fi; \
	status=0; \
	$(MAKE) --no-print-directory -k pnr-units || status=1; \
	if [ -n "$(PNR_NETLISTS)" ]; then \
	  wait $$netlists || { status=1; echo "FAIL pnr: a netlist run failed, see $(BUILD)/pnr/netlists.log"; }; \
	  grep -E '^(netlist-|FAIL netlist-|(PASS|FAIL) top_[a-z]+_netlist_(xstart|e2e):)' $(BUILD)/pnr/netlists.log || true; \
	fi; \
	exit $$status

pnr-units:
	@$(MAKE) --no-print-directory -k $(foreach build,$(PNR_BUILDS),$(PNR_TOPS:%=pnr-run-$(build).%))

# Plain make pnr also runs the full netlists of make synth beside the
# layouts: both builds from X and the large build in its top-level test
PNR_NETLISTS := $(if $(filter command line environment,$(origin PNR_TOPS) $(origin PNR_BUILDS)),,yes)

pnr-netlists:
	@failed=0; \
	for build in $(BUILDS); do \
	  $(MAKE) --no-print-directory netlist-xstart NETLIST_BUILD=$$build || failed=1; \
	done; \
	$(MAKE) --no-print-directory netlist-top NETLIST_BUILD=large || failed=1; \
	[ $$failed -eq 0 ]

pnr-table:
	@python3 syn/pnr_result.py table $(BUILD)/pnr

# One unit of one build, such as pnr-run-small.mg_cs
pnr-run-%: PNR_BUILD = $(basename $*)
pnr-run-%: PNR_TOP = $(patsubst .%,%,$(suffix $*))
pnr-run-%: PNR_DIR = $(BUILD)/pnr/$(PNR_BUILD)/$(PNR_TOP)
pnr-run-%: PNR_SYNTH = $(BUILD)/synth/$(PNR_BUILD)/$(PNR_TOP)
pnr-run-%:
	@[ -n "$(filter $(PNR_BUILD),$(BUILDS))" ] && [ -n "$(PNR_TOP)" ] \
	  || { echo "pnr: $* names no build and unit, use pnr-run-<build>.<top>"; exit 1; }
	@$(MAKE) --no-print-directory synth-run-$*
	@echo "pnr $(PNR_BUILD) $(PNR_TOP)"
	@rm -rf $(PNR_DIR) && mkdir -p $(PNR_DIR)
	@git rev-parse --short HEAD > $(PNR_DIR)/commit.txt
	@git diff --quiet HEAD -- rtl syn tools || echo "with changes not committed" >> $(PNR_DIR)/commit.txt
	@$(call pnr_flow,$(PNR_DIR),$(PNR_TOP),$(PNR_SYNTH)/$(PNR_TOP).v,$(JOBS)) > $(PNR_DIR)/flow.log 2>&1 \
	  || { tail -n 20 $(PNR_DIR)/flow.log; echo "FAIL pnr $(PNR_BUILD) $(PNR_TOP), see $(PNR_DIR)/flow.log"; exit 1; }
	@$(MAKE) --no-print-directory pnr-check-$*
	@rm -f $(PNR_DIR)/results/asap7/$(PNR_TOP)/base/[1-5]_*.odb $(PNR_DIR)/results/asap7/$(PNR_TOP)/base/6_1_* \
	  $(PNR_DIR)/results/asap7/$(PNR_TOP)/base/route.guide

# Check a finished layout again, for example with another EQUIV_WALL:
# make pnr-check-large.mg_cs. The netlist that synthesis last wrote must be
# the one that was laid out.
pnr-check-%: PNR_BUILD = $(basename $*)
pnr-check-%: PNR_TOP = $(patsubst .%,%,$(suffix $*))
pnr-check-%: PNR_DIR = $(BUILD)/pnr/$(PNR_BUILD)/$(PNR_TOP)
pnr-check-%: PNR_SYNTH = $(BUILD)/synth/$(PNR_BUILD)/$(PNR_TOP)
pnr-check-%: PNR_ROUTED = $(PNR_DIR)/results/asap7/$(PNR_TOP)/base/6_final.v
pnr-check-%:
	@[ -n "$(filter $(PNR_BUILD),$(BUILDS))" ] && [ -n "$(PNR_TOP)" ] \
	  || { echo "pnr: $* names no build and unit, use pnr-check-<build>.<top>"; exit 1; }
	@cmp -s $(PNR_SYNTH)/$(PNR_TOP).v $(PNR_DIR)/results/asap7/$(PNR_TOP)/base/1_2_yosys.v \
	  || { echo "FAIL pnr $(PNR_BUILD) $(PNR_TOP): the layout is not of the last synthesized netlist"; exit 1; }
	@$(call pnr_script,$(PNR_DIR),$(PNR_TOP),$(PNR_SYNTH)/$(PNR_TOP).v,syn/signoff.tcl) > $(PNR_DIR)/signoff.log 2>&1 \
	  || { tail -n 20 $(PNR_DIR)/signoff.log; echo "FAIL pnr $(PNR_BUILD) $(PNR_TOP), see $(PNR_DIR)/signoff.log"; exit 1; }
	@$(call equiv_check,$(PNR_DIR)/equiv,$(PNR_TOP),$(PNR_ROUTED),$(PNR_SYNTH)/stages,$(SLOW_LIBS),$(MACROS),\
	  $(call build_defines,$(PNR_BUILD)),$(call top_sources,$(PNR_BUILD),$(PNR_TOP)),$(EQUIV_WALL)) || true
	@python3 syn/pnr_result.py row $(PNR_DIR) $(PNR_TOP) || { echo "FAIL pnr $(PNR_BUILD) $(PNR_TOP)"; exit 1; }

# Time the ten worst endpoints of each top's netlist (make synth, ideal
# clock) in the routed layout of their unit (make pnr) at the slow corner.
# It fails when an endpoint's unit has no finished layout, an endpoint is not
# found in it, or its routed slack is negative.
timing-endpoints:
	@failed=0; \
	for build in $(BUILDS); do \
	  units=$$(python3 syn/endpoints.py split $(BUILD) $$build) || { failed=1; continue; }; \
	  for unit in $$units; do \
	    PNR_ENDPOINTS_FILE=$(abspath $(BUILD))/pnr/$$build/$$unit/endpoints.in \
	    $(call pnr_script,$(BUILD)/pnr/$$build/$$unit,$$unit,$(BUILD)/synth/$$build/$$unit/$$unit.v,syn/endpoints.tcl) \
	      > $(BUILD)/pnr/$$build/$$unit/endpoints.log 2>&1 || { echo "endpoints: $$unit of the $$build build failed to run"; failed=1; }; \
	  done; \
	  echo "timing-endpoints $$build, setup slack in ps:"; \
	  python3 syn/endpoints.py table $(BUILD) $$build || failed=1; \
	done; \
	[ $$failed -eq 0 ]

# Time the paths between the copies of each voted register in the routed
# layouts of the voted units of each build at the slow corner (make pnr
# first). It fails when a copy has no timed path from its peers or one misses
# the clock.
timing-voted:
	@failed=0; \
	for build in $(PNR_BUILDS); do \
	  for unit in $(TMR_UNITS:%=mg_%); do \
	    folder=$(BUILD)/pnr/$$build/$$unit; \
	    [ -f $$folder/reports/asap7/$$unit/base/signoff.txt ] \
	      || { echo "voted paths: $$unit of the $$build build has no finished layout, run make pnr"; failed=1; continue; }; \
	    echo "voted paths: timing $$unit of the $$build build"; \
	    $(call pnr_script,$$folder,$$unit,$(BUILD)/synth/$$build/$$unit/$$unit.v,syn/voted_paths.tcl) \
	      > $$folder/voted_paths.log 2>&1 || { echo "voted paths: $$unit failed to run, see $$folder/voted_paths.log"; failed=1; continue; }; \
	    python3 syn/voted_paths.py $$folder $$unit || failed=1; \
	  done; \
	done; \
	[ $$failed -eq 0 ]

# Model-check the protocols, outside CI
model:
	@[ -n "$(MODELS)" ] || { echo "no models in model/"; exit 1; }
	@mkdir -p $(BUILD)/model
	@failed=0; \
	for source in $(MODELS); do \
	  name=$$(basename $$source .m); \
	  echo "model $$name"; \
	  if rumur --output $(BUILD)/model/$$name.c $$source \
	    && $(CC) -std=c11 -O2 -mcx16 -o $(BUILD)/model/$$name $(BUILD)/model/$$name.c -lpthread \
	    && $(BUILD)/model/$$name > $(BUILD)/model/$$name.log 2>&1; then \
	    echo "PASS $$name: $$(grep -E 'states, .* rules fired' $(BUILD)/model/$$name.log)"; \
	  else \
	    echo "FAIL $$name, see $(BUILD)/model/$$name.log"; \
	    failed=$$((failed + 1)); \
	  fi; \
	done; \
	[ $$failed -eq 0 ]

# Run every formal proof, one SymbiYosys task each, into build/formal/. A
# proof that ends in anything but a pass, including an undecided induction
# or a time-out, fails the target.
FORMAL_PROOFS := mg_buf.core mg_buf.ownership \
                 mg_arq.sender mg_arq.receiver mg_arq.progress mg_arq.buffers \
                 mg_arq.lost_exp mg_arq.wrap mg_arq.lead_wrap mg_arq.lead_rx_wrap

formal:
	@$(MAKE) --no-print-directory -k -j$(JOBS) $(call longest_first,$(FORMAL_PROOFS:%=formal-run-%)) || true
	@$(MAKE) --no-print-directory formal-summary

formal-summary:
	@passed=0; failed=0; \
	for proof in $(FORMAL_PROOFS); do \
	  read -r status code seconds < $(BUILD)/formal/$$proof/status 2>/dev/null || status=; \
	  if [ "$$status" = PASS ]; then \
	    passed=$$((passed + 1)); \
	  else \
	    echo "FAIL formal $$proof: $${status:-no result}, see $(BUILD)/formal/$$proof/logfile.txt"; \
	    failed=$$((failed + 1)); \
	  fi; \
	done; \
	echo "formal: $$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]

# Run the buffer proofs of mg_arq on copies of the RTL with deliberate faults,
# and expect each to fail
formal-faults:
	python3 formal/run_faults.py --build $(BUILD) --jobs $(JOBS)

formal-run-%:
	@echo "formal $*"
	@mkdir -p $(BUILD)/formal
	@sby -f formal/$(basename $*).sby $(patsubst .%,%,$(suffix $*)) -d $(BUILD)/formal/$* \
	  > $(BUILD)/formal/$*.log 2>&1 || true
	@read -r status code rest < $(BUILD)/formal/$*/status 2>/dev/null || status="no result"; \
	seconds=$$(grep -o 'Elapsed clock time.*(\([0-9]*\))' $(BUILD)/formal/$*/logfile.txt 2>/dev/null \
	  | grep -o '([0-9]*)' | tr -d '()'); \
	echo "$${seconds:-?}" > $(BUILD)/formal/$*.seconds; \
	echo "formal $*: $$status in $${seconds:-?} s"

# Run each drawn mutant of a unit whose tests pass against those tests. Each
# mutant's tests stop at the first that fails.
mutants:
	python3 dv/mutants/run_mutants.py --build $(BUILD) --jobs $(JOBS)

# Continuous integration: lint, the tests and the reference scenario, elab,
# the proofs, the mutants and coverage as one pool of JOBS jobs, longest first,
# then the totals of each. The mutants start once the unit tests they need
# have passed, with MUTANT_JOBS of their own. The two-modem cover points are
# read from the logs of this run.
CI_TESTS = $(TESTS) $(SCENARIO_TESTS)
CI_COVERAGE_BUILD = $(BUILD)/cov
MUTANT_TESTS = $(sort $(shell awk -F'\t' -v only=',$(MUTANT_ONLY),' \
  'NR > 1 && (only == ",," || index(only, "," $$1 ",")) { print $$8 }' dv/mutants/mutants.tsv))
MUTANT_JOBS ?= $(JOBS)
MUTANT_ONLY ?=
CI_POOL = $(call longest_first,ci-mutants ci-coverage ci-formal-faults $(CI_TESTS:%=test-run-%) $(FORMAL_PROOFS:%=formal-run-%) \
  $(BUILDS:%=lint-%) $(BUILDS:%=elab-%) $(TMR_CHECKS))

ci:
	@rm -rf $(CI_COVERAGE_BUILD)/coverage && mkdir -p $(CI_COVERAGE_BUILD)/coverage
	@started=$$SECONDS; status=0; \
	$(MAKE) --no-print-directory -k -j$(JOBS) $(CI_POOL) 2>&1 | tee $(BUILD)/ci.log || status=1; \
	echo "ci: every job ended after $$((SECONDS - started)) s"; \
	grep -E '^(PASS|FAIL) top_large_scenario_' $(BUILD)/ci.log > $(BUILD)/scenario.log || true; \
	$(MAKE) --no-print-directory test-summary T='$(CI_TESTS)' || status=1; \
	$(MAKE) --no-print-directory formal-summary || status=1; \
	$(MAKE) --no-print-directory scenario-summary || status=1; \
	$(MAKE) --no-print-directory coverage-report BUILD=$(CI_COVERAGE_BUILD) COVERAGE_RESULTS=$(BUILD) || status=1; \
	echo "ci: $$([ $$status -eq 0 ] && echo passed || echo FAILED) in $$((SECONDS - started)) s on $(JOBS) jobs"; \
	exit $$status

# The coverage jobs run in a make of their own with the coverage folder as
# BUILD, because the test declarations fix their input paths under BUILD when
# they are read. That make takes its jobs from the same pool.
ci-coverage:
	@started=$$SECONDS; status=0; \
	$(MAKE) --no-print-directory -k $(COVERAGE_JOBS) BUILD=$(CI_COVERAGE_BUILD) || status=$$?; \
	echo $$((SECONDS - started)) > $(CI_COVERAGE_BUILD)/coverage.seconds; \
	exit $$status

# The deliberate faults of the proofs run one at a time in one job of the pool
ci-formal-faults:
	@started=$$SECONDS; \
	python3 formal/run_faults.py --build $(BUILD) --jobs 1 > $(BUILD)/formal-faults.log 2>&1 \
	  || { cat $(BUILD)/formal-faults.log; echo "FAIL formal-faults"; exit 1; }; \
	echo $$((SECONDS - started)) > $(BUILD)/formal-faults.seconds
	@cat $(BUILD)/formal-faults.log

ci-mutants: $(MUTANT_TESTS:%=test-run-%)
	@started=$$SECONDS; status=0; \
	python3 dv/mutants/run_mutants.py --build $(BUILD) --jobs $(MUTANT_JOBS) $(if $(MUTANT_ONLY),--only $(MUTANT_ONLY)) \
	  > $(BUILD)/mutants.log 2>&1 || status=$$?; \
	echo $$((SECONDS - started)) > $(BUILD)/mutants.seconds; \
	cat $(BUILD)/mutants.log; \
	exit $$status

# Write the expected seconds of the jobs of the last run to JOB_SECONDS,
# keeping the entries of jobs that did not run or did not pass, and dropping
# those of jobs that no longer exist
JOB_TESTS = $(sort $(TESTS) $(TOP_TESTS) $(LONG_TESTS) $(PERIPHERY_TESTS))
JOB_NAMES = $(JOB_TESTS:%=test-run-%) $(JOB_TESTS:%=coverage-run-%) $(JOB_TESTS:%=coverage-model-%) \
  $(FORMAL_PROOFS:%=formal-run-%) ci-mutants ci-coverage ci-formal-faults
job-seconds:
	@{ grep -v '^#' $(JOB_SECONDS) 2>/dev/null | awk -v names='$(JOB_NAMES)' \
	    'BEGIN { split(names, list, " "); for (i in list) known[list[i]] = 1 } $$1 in known'; \
	  for name in $(JOB_TESTS); do \
	    [ "$$(cat $(BUILD)/$$name/status 2>/dev/null)" != PASS ] \
	      || echo "test-run-$$name $$(cut -d' ' -f2 $(BUILD)/$$name/seconds)"; \
	    [ ! -f $(CI_COVERAGE_BUILD)/$$name/coverage_seconds ] \
	      || echo "coverage-run-$$name $$(cut -d' ' -f2 $(CI_COVERAGE_BUILD)/$$name/coverage_seconds)"; \
	    [ ! -f $(CI_COVERAGE_BUILD)/coverage/models/$$name.seconds ] \
	      || echo "coverage-model-$$name $$(cut -d' ' -f2 $(CI_COVERAGE_BUILD)/coverage/models/$$name.seconds)"; \
	  done; \
	  for proof in $(FORMAL_PROOFS); do \
	    seconds=$$(cat $(BUILD)/formal/$$proof.seconds 2>/dev/null || true); \
	    [[ ! "$$seconds" =~ ^[0-9]+$$ ]] || echo "formal-run-$$proof $$seconds"; \
	  done; \
	  [ ! -f $(BUILD)/mutants.seconds ] || echo "ci-mutants $$(cat $(BUILD)/mutants.seconds)"; \
	  [ ! -f $(BUILD)/formal-faults.seconds ] || echo "ci-formal-faults $$(cat $(BUILD)/formal-faults.seconds)"; \
	  [ ! -f $(CI_COVERAGE_BUILD)/coverage.seconds ] || echo "ci-coverage $$(cat $(CI_COVERAGE_BUILD)/coverage.seconds)"; \
	} | awk '{ seconds[$$1] = $$2 } END { for (name in seconds) print name, seconds[name] }' | sort \
	  | { echo "# Expected seconds of each job of make ci, written by make job-seconds"; cat; } > $(JOB_SECONDS).new
	@mv $(JOB_SECONDS).new $(JOB_SECONDS)
	@echo "job-seconds: $$(wc -l < $(JOB_SECONDS)) jobs in $(JOB_SECONDS)"

format:
	verible-verilog-format --inplace $$(find rtl dv -name '*.sv' -o -name '*.svh')

clean:
	rm -rf $(BUILD)
