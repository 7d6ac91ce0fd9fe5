# Mangaia-ISL build

SHELL := bash
.SHELLFLAGS := -eu -o pipefail -c
.DEFAULT_GOAL := all

BUILD := build
JOBS ?= $(shell nproc)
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

# Voted register that synthesis must keep in three copies
TMR_WIDTH := 8
TMR_SOURCES := rtl/common/mg_tmr_copy.sv rtl/common/mg_tmr_reg.sv dv/common/mg_tmr_survival.sv

# Each dv/<area>/tests.mk adds its test names to TESTS and sets, per name,
# _TOP and _FILES, and where needed _PRE (run first), _ARGS (plusargs),
# _SEEDS (1 unless set) and _RANDOM_INIT (modules that start from random
# values drawn from the seed). A test in KNOWN_FAILING still runs, and its
# failure is reported but does not fail the target; doc/known_issues.rst
# gives the reason for each.
TESTS :=
KNOWN_FAILING :=
include tools/tools.mk
include $(sort $(wildcard dv/*/tests.mk))

RUN_TESTS := $(or $(T),$(TESTS))
MODELS := $(wildcard model/*.m)

.PHONY: all lint test elab model mutants format clean tmr-check

all: lint test elab

# Lint each build with Verilator and slang
lint: $(BUILDS:%=lint-%)

lint-%:
	@echo "lint $*: verilator"
	verilator --lint-only -Wall rtl/lint/verilator.vlt -f $(FLIST_$*) --top-module $(TOP)
	@echo "lint $*: slang"
	slang -q -Werror -f $(FLIST_$*) --top $(TOP)

# Run the tests in parallel, one line each, then the totals
test:
	@[ -n "$(RUN_TESTS)" ] || { echo "no tests declared"; exit 1; }
	@$(MAKE) --no-print-directory -j$(JOBS) $(RUN_TESTS:%=test-run-%)
	@passed=0; failed=0; known=""; \
	for name in $(RUN_TESTS); do \
	  if [ "$$(cat $(BUILD)/$$name/status 2>/dev/null)" = PASS ]; then \
	    passed=$$((passed + 1)); \
	    case " $(KNOWN_FAILING) " in *" $$name "*) \
	      echo "note: $$name passes, take it off the known-failing list";; esac; \
	  else \
	    case " $(KNOWN_FAILING) " in \
	      *" $$name "*) known="$$known $$name";; \
	      *) failed=$$((failed + 1));; \
	    esac; \
	  fi; \
	done; \
	[ -z "$$known" ] || echo "known failing (doc/known_issues.rst):$$known"; \
	echo "$$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]

test-run-%: export TEST_NAME = $*
test-run-%: export TEST_DIR = $(BUILD)/$*
test-run-%: export TEST_TOP = $($*_TOP)
test-run-%: export TEST_FILES = $($*_FILES)
test-run-%: export TEST_PRE = $($*_PRE)
test-run-%: export TEST_ARGS = $($*_ARGS)
test-run-%: export TEST_SEEDS = $($*_SEEDS)
test-run-%: export TEST_RANDOM_INIT = $($*_RANDOM_INIT)
test-run-%:
	@$(SIM_TEST)

# Read each build as synthesis does, then check the voted registers
elab: $(BUILDS:%=elab-%) tmr-check

elab-%:
	@echo "elab $*"
	$(call elab_design,$(FLIST_$*),$(TOP))

tmr-check:
	$(call tmr_check,$(BUILD)/tmr_check,$(TMR_WIDTH),$(SLOW_LIBS),$(TMR_SOURCES))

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

# Run each drawn mutant of a unit whose tests pass against those tests
mutants:
	python3 dv/mutants/run_mutants.py --build $(BUILD) --jobs $(JOBS)

format:
	verible-verilog-format --inplace $$(find rtl dv -name '*.sv' -o -name '*.svh')

clean:
	rm -rf $(BUILD)
