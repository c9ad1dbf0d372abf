# ============================================================================
# Makefile : lint, elaboration and tests of Bingol-FRC
# ============================================================================

SHELL      := /bin/bash
BUILD_ROOT ?= $(CURDIR)/build
BUILDS     := tv gaming
TOP        := frc_top
JOBS       ?= $(shell nproc)

# A command that asks for coverage builds everything in a folder of its own,
# so that no build made without coverage is reused, and make test collects
# the data there.
ifneq ($(filter coverage,$(MAKECMDGOALS)),)
override BUILD_ROOT := $(BUILD_ROOT)/coverage
COVERAGE_DIR        := $(BUILD_ROOT)/data

# A top-level case built for coverage runs about one and a half times as
# long as a plain one, which takes the longest case past the usual half hour,
# so each test is allowed an hour.
TEST_TIMEOUT ?= 3600
export TEST_TIMEOUT
endif
export BUILD_ROOT JOBS

# Verilator builds share one compiler cache when ccache is installed.
ifneq ($(shell command -v ccache),)
OBJCACHE   ?= ccache
CCACHE_DIR ?= $(BUILD_ROOT)/ccache
export OBJCACHE CCACHE_DIR
endif

.PHONY: all lint elab test test-logs mutants formal coverage lock quality throughput synth pnr clean

# Runs a command and prints the wall time of its target.
timed = @start=$$(date +%s); $(1); status=$$?; \
  echo "$@: $$(( $$(date +%s) - start )) s, exit $$status"; exit $$status

all: lint elab test

# ----------------------------------------------------------------------------
# Lint: Verilator -Wall and slang on each build
# ----------------------------------------------------------------------------
lint: $(addprefix lint-,$(BUILDS))

lint-%:
	$(call timed,verilator --lint-only -Wall --top-module $(TOP) -F rtl/frc_$*.f \
	  && slang --quiet --top $(TOP) -F rtl/frc_$*.f \
	  && slang --quiet -DFRC_ASAP7_MACROS --top $(TOP) -F rtl/frc_$*.f rtl/common/frc_asap7_macros.sv)

# ----------------------------------------------------------------------------
# Elaboration: no latch, loop, undriven or multiply driven net
# ----------------------------------------------------------------------------
elab: $(addprefix elab-,$(BUILDS))

elab-%:
	mkdir -p $(BUILD_ROOT)/elab
	$(call timed,TMPDIR=/tmp yosys -q -l $(BUILD_ROOT)/elab/$*.log \
	  -p "read_slang -DSYNTHESIS --top $(TOP) -F rtl/frc_$*.f; tcl syn/elab_check.tcl")

# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------
# The testbench builds are made first, side by side, so that no test's
# time-out runs while it waits for one and no build starts late in the list.
TEST_ENV := $(if $(COVERAGE_DIR),COVERAGE_DIR=$(COVERAGE_DIR) PATH=$(CURDIR)/dv/coverage/bin:$$PATH)

# A chip testbench made before the wrapper or its list of unit-counted files
# last changed is removed, because run.sh does not track either.
COVERAGE_TOOLS := dv/coverage/bin/verilator dv/coverage/top_unit_only.txt

test: test-logs
	$(if $(COVERAGE_DIR),rm -rf $(COVERAGE_DIR))
	$(if $(COVERAGE_DIR),for binary in $(BUILD_ROOT)/tb/frc_tb $(BUILD_ROOT)/tb_gaming/frc_tb; do \
	  for tool in $(COVERAGE_TOOLS); do [ ! $$binary -ot $$tool ] || rm -f $$binary; done; done)
	$(call timed,$(TEST_ENV) dv/tb/run.sh --build \
	  && $(TEST_ENV) dv/run_tests.sh dv/tests.list; \
	  status=$$?; touch $(BUILD_ROOT)/logs/test.done; (exit $$status))

# Results of an earlier run are cleared before make test and the mutants
# start, so that the mutants wait for this run's.
test-logs:
	mkdir -p $(BUILD_ROOT)/logs
	rm -f $(BUILD_ROOT)/logs/*.status $(BUILD_ROOT)/logs/test.done

# ----------------------------------------------------------------------------
# Line, branch and cover-point coverage of the RTL over make test
# ----------------------------------------------------------------------------
coverage: test
	$(call timed,dv/coverage/report.py --data $(COVERAGE_DIR) --list dv/tests.list \
	  --exclude dv/coverage/exclusions.txt --plan doc/test_plan.rst --out $(BUILD_ROOT)/report \
	  --build tv=rtl/frc_tv.f --build gaming=rtl/frc_gaming.f \
	  --known dv/known_failures.txt)

# ----------------------------------------------------------------------------
# Deliberate one-line faults, each run on a copy of rtl/
# ----------------------------------------------------------------------------
# With make test or make coverage in the same parallel command, the mutants
# run beside the tests and take their unchanged-design results from them as
# each unit test ends. Their wall-clock limit is doubled there, because they
# share the machine with the tests. A serial make runs them after the tests,
# because a mutant waiting for a test that has not started would never end.
PARALLEL   := $(filter-out -j1,$(filter -j%,$(MAKEFLAGS)))
MUTANT_ENV := $(if $(PARALLEL),$(if $(filter test coverage,$(MAKECMDGOALS)),\
  MUTANT_BASE_WAIT=1 MUTANT_TIMEOUT=$${MUTANT_TIMEOUT:-1800}))

mutants: | $(if $(filter test coverage,$(MAKECMDGOALS)),$(if $(PARALLEL),test-logs,test))
	$(call timed,$(MUTANT_ENV) dv/mutants/run.sh)

# ----------------------------------------------------------------------------
# SymbiYosys proofs at small sizes
# ----------------------------------------------------------------------------
formal:
	$(call timed,dv/formal/run.sh)

# ----------------------------------------------------------------------------
# Frame lock: 2,000-frame runs of the timing units, outside make test
# ----------------------------------------------------------------------------
lock:
	dv/unit/lock/run.sh full

# ----------------------------------------------------------------------------
# Picture quality of the motion model against minterpolate, outside make test
# ----------------------------------------------------------------------------
quality:
	python3 dv/quality/quality.py --work $(BUILD_ROOT)/quality

# ----------------------------------------------------------------------------
# Long throughput runs at 3840x128 and 3840x256, outside make test
# ----------------------------------------------------------------------------
# The 3840x256 run can outlast the 30-minute time-out of make test, so this
# target allows four hours per test.
throughput:
	TEST_TIMEOUT=$${TEST_TIMEOUT:-14400} dv/run_tests.sh dv/throughput.list

# ----------------------------------------------------------------------------
# Bottom-up synthesis and pre-placement timing on ASAP7, outside make test
# ----------------------------------------------------------------------------
synth:
	syn/synth.sh

pnr:
	syn/pnr.sh $(PNR_UNITS)

clean:
	rm -rf $(BUILD_ROOT)
