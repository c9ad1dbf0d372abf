# ============================================================================
# Makefile : lint, elaboration and tests of Bingol-FRC
# ============================================================================

SHELL      := /bin/bash
BUILD_ROOT ?= $(CURDIR)/build
BUILDS     := tv gaming
TOP        := frc_top
export BUILD_ROOT

.PHONY: all lint elab test mutants formal lock quality throughput synth pnr clean

all: lint elab test

# ----------------------------------------------------------------------------
# Lint: Verilator -Wall and slang on each build
# ----------------------------------------------------------------------------
lint: $(addprefix lint-,$(BUILDS))

lint-%:
	verilator --lint-only -Wall --top-module $(TOP) -F rtl/frc_$*.f
	slang --quiet --top $(TOP) -F rtl/frc_$*.f

# ----------------------------------------------------------------------------
# Elaboration: no latch, loop, undriven or multiply driven net
# ----------------------------------------------------------------------------
elab: $(addprefix elab-,$(BUILDS))

elab-%:
	mkdir -p $(BUILD_ROOT)/elab
	TMPDIR=/tmp yosys -q -l $(BUILD_ROOT)/elab/$*.log -p "read_slang -DSYNTHESIS --top $(TOP) -F rtl/frc_$*.f; tcl syn/elab_check.tcl"

# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------
test:
	dv/run_tests.sh dv/tests.list

# ----------------------------------------------------------------------------
# Deliberate one-line faults, each run on a copy of rtl/
# ----------------------------------------------------------------------------
mutants:
	dv/mutants/run.sh

# ----------------------------------------------------------------------------
# SymbiYosys proofs at small sizes
# ----------------------------------------------------------------------------
formal:
	dv/formal/run.sh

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
# Long throughput run at 3840x256, outside make test
# ----------------------------------------------------------------------------
throughput:
	dv/tb/run.sh top_throughput_long

# ----------------------------------------------------------------------------
# Full-size synthesis and pre-placement timing on ASAP7, outside make test
# ----------------------------------------------------------------------------
synth:
	syn/synth.sh

pnr:
	syn/pnr.sh $(PNR_UNITS)

clean:
	rm -rf $(BUILD_ROOT)
