# Bluefish-MCD

SHELL := /bin/bash
ROOT := $(CURDIR)
BUILD_DIR ?= $(ROOT)/build
export BUILD_DIR
PYTHON ?= python3

# Top levels linted, elaborated and synthesized
LINT_TOPS ?= bmcd_top

# Testbenches run by make test, as folders under dv/
TEST_BENCHES ?= unit/common model/check unit/in unit/pfb unit/fft unit/frontend unit/post unit/post/lead4 smoke/in smoke/pfb smoke/fft smoke/post smoke/vv smoke/soft smoke/pre smoke/plan smoke/plan/build_a smoke/csr smoke/tmon smoke/rpt unit/tmon smoke/top top_stim model/slot/check top_s top_a

.PHONY: all lint lint-verilator lint-slang test elab fxp formal coverage synth synth-frontend mutants mutants-draw clean

all: lint elab test

lint: lint-verilator lint-slang

lint-verilator:
	@for build in s a; do \
	  for top in $(LINT_TOPS); do \
	    echo "== verilator lint build $$build $$top"; \
	    verilator --lint-only -Wall -Irtl/common -Wno-MULTITOP \
	      -f rtl/bmcd_$$build.f --top-module $$top || exit 1; \
	  done; \
	done

lint-slang:
	@for build in s a; do \
	  for top in $(LINT_TOPS); do \
	    echo "== slang build $$build $$top"; \
	    slang -q --top $$top -Irtl/common -f rtl/bmcd_$$build.f -Wextra --error-limit=50 || exit 1; \
	  done; \
	done

# One instrumented build and run serves both when test and coverage are asked together
SHARED_COVERAGE := $(if $(filter test,$(MAKECMDGOALS)),$(if $(filter coverage,$(MAKECMDGOALS)),1,0),0)

test: fxp
	COVERAGE=$(SHARED_COVERAGE) PARALLEL=$${PARALLEL:-4} JOBS=$${JOBS:-2} scripts/run_tests.sh $(TEST_BENCHES)

elab:
	@for build in s a; do \
	  for top in $(LINT_TOPS); do \
	    echo "== yosys elab build $$build $$top"; \
	    TMPDIR=/tmp scripts/elab.sh rtl/bmcd_$$build.f $$top || exit 1; \
	  done; \
	done

fxp:
	$(PYTHON) dv/fxp/channelizer.py --check
	$(PYTHON) dv/fxp/gen_vv_tables.py --check
	$(PYTHON) dv/fxp/gen_post_sine.py --check
	$(PYTHON) dv/fxp/gen_fft_twiddle.py --check

synth:
	@for top in $(LINT_TOPS); do TMPDIR=/tmp scripts/synth.sh rtl/bmcd_s.f $$top || exit 1; done

coverage: fxp $(if $(filter 1,$(SHARED_COVERAGE)),test)
	COVERAGE_RUN=$(if $(filter 1,$(SHARED_COVERAGE)),0,1) PARALLEL=$${PARALLEL:-4} JOBS=$${JOBS:-2} \
	  scripts/coverage.sh $(TEST_BENCHES)

formal:
	TMPDIR=/tmp scripts/formal.sh

synth-frontend:
	TMPDIR=/tmp scripts/power_frontend.sh

mutants:
	$(PYTHON) scripts/mutants.py run

mutants-draw:
	@echo "use: python3 scripts/mutants.py draw UNIT COUNT KIND BENCH TEST"

clean:
	rm -rf $(BUILD_DIR)
