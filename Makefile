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

.PHONY: all lint lint-verilator lint-slang lint-header test elab fxp formal coverage synth synth-frontend gate power pnr mutants mutants-draw closed-loop clean

all: lint elab test

lint: lint-verilator lint-slang lint-header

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

lint-header:
	@echo "== register header, C99 and C++11"
	@gcc -std=c99 -fsyntax-only -Wall -Wextra -pedantic -Werror -x c sw/bmcd_regs.h
	@g++ -std=c++11 -fsyntax-only -Wall -Wextra -pedantic -Werror -x c++ sw/bmcd_regs.h

# One instrumented build and run serves both when test and coverage are asked together
SHARED_COVERAGE := $(if $(filter test,$(MAKECMDGOALS)),$(if $(filter coverage,$(MAKECMDGOALS)),1,0),0)

test: fxp
	COVERAGE=$(SHARED_COVERAGE) PARALLEL=$${PARALLEL:-$$(nproc)} JOBS=$${JOBS:-2} scripts/run_tests.sh $(TEST_BENCHES)

# Closed timing loop of 256 terminals, outside CI because it runs for half an hour
closed-loop: fxp
	JOBS=$${JOBS:-2} scripts/run_tests.sh top_loop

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

coverage: fxp $(if $(filter 1,$(SHARED_COVERAGE)),test)
	COVERAGE_RUN=$(if $(filter 1,$(SHARED_COVERAGE)),0,1) PARALLEL=$${PARALLEL:-$$(nproc)} JOBS=$${JOBS:-2} \
	  scripts/coverage.sh $(TEST_BENCHES)

formal:
	TMPDIR=/tmp scripts/formal.sh

mutants:
	$(PYTHON) scripts/mutants.py run

mutants-draw:
	@echo "use: python3 scripts/mutants.py draw UNIT COUNT KIND BENCH TEST"

clean:
	rm -rf $(BUILD_DIR)

# Synthesis, gate-level runs, power and layout, outside CI

# Units laid out by make pnr, smallest first
PNR_UNITS ?= bmcd_in bmcd_rpt bmcd_fft bmcd_csr bmcd_plan bmcd_tmon bmcd_soft bmcd_vv bmcd_pre bmcd_pfb bmcd_post

.PHONY: synth synth-frontend gate power pnr

# Builds run side by side, each under 3.5 GB, and print their logs when all are done
SYNTH_BUILDS ?= s a

synth:
	@mkdir -p $(BUILD_DIR)/synth; \
	echo "== synthesize builds $(SYNTH_BUILDS), logs in $(BUILD_DIR)/synth"; \
	for build in $(SYNTH_BUILDS); do \
	  (SYNTH_DIR=$(BUILD_DIR)/synth/$$build SYNTH_POWER=0 TMPDIR=/tmp \
	    scripts/synth.sh rtl/bmcd_$$build.f bmcd_top >$(BUILD_DIR)/synth/$$build.log 2>&1; \
	    echo $$? >$(BUILD_DIR)/synth/$$build.rc) & \
	done; wait; \
	status=0; for build in $(SYNTH_BUILDS); do \
	  echo "== build $$build"; cat $(BUILD_DIR)/synth/$$build.log; \
	  [ "$$(cat $(BUILD_DIR)/synth/$$build.rc)" = 0 ] || status=1; \
	done; exit $$status

synth-frontend:
	TMPDIR=/tmp scripts/power_frontend.sh

gate:
	TMPDIR=/tmp scripts/gate.sh

power:
	TMPDIR=/tmp scripts/power.sh

pnr:
	scripts/pnr.sh $(PNR_UNITS)
