# Benalla-PRP build and verification targets.
SHELL := /bin/bash
PYTHON ?= python3
JOBS ?= $(shell nproc)
BUILDS := default pnr min max

include tools/tools.mk

.PHONY: ci lint test elab model formal formal-ci coverage mutants mutants-ci synth synth-pnr clean

ci: lint test elab formal-ci mutants-ci

# LINT
lint: $(BUILDS:%=lint-%)

lint-%:
	verilator --lint-only -Wall -f rtl/build/$*.f --top-module bnl_top
	slang -f rtl/build/$*.f --top bnl_top -Werror

# SIMULATION
test:
	$(TEST_RUNNER) --jobs $(JOBS)

test-%:
	$(TEST_RUNNER) --jobs $(JOBS) $*

# ELABORATION
elab:
	$(foreach build,$(ELAB_BUILDS),$(call elab_build,$(build)) &&) true

# MUTANTS (deliberate test bugs applied to copies)
# CI leaves out the two rows that survive with neither a test nor a proof:
# M33 changes the service order of the port FIFOs, which the interface note
# does not state, and M36 moves the PTP correction by less than its 6.4 ns
# bound. make mutants runs every row.
MUTANTS_OUT_OF_CI ?= M33,M36

mutants:
	$(PYTHON) dv/mutants/run.py --jobs $(JOBS)

mutants-ci:
	$(PYTHON) dv/mutants/run.py --jobs $(JOBS) --exclude $(MUTANTS_OUT_OF_CI)

# FORMAL
# Every proof job. CI runs the jobs that finish in minutes: both buffer-manager
# jobs and the bounded check of the hashed table.
formal:
	set -e; for job in $$(find dv -name '*.sby' | sort); do \
	  (cd $$(dirname $$job) && sby -f $$(basename $$job)); done

formal-ci:
	set -e; for job in $$(find dv/formal -name '*.sby' | sort); do \
	  (cd $$(dirname $$job) && sby -f $$(basename $$job)); done
	cd dv/tables/formal && sby -f bnl_hash_table.sby bmc

# LINE, BRANCH AND COVER-POINT COVERAGE
# One model per testbench, shared by its tests. Builds and runs share one job
# pool of COVERAGE_JOBS. The full skew test alone runs longer under coverage
# than the rest of the flow, so it is left out, which can only lower the figures.
COVERAGE_JOBS ?= $(JOBS)
COVERAGE_SKIP ?= top_skew_full

coverage:
	$(PYTHON) dv/scripts/coverage.py --jobs $(COVERAGE_JOBS) $(COVERAGE_SKIP:%=--skip %)

# SYNTHESIS (outside CI)
synth:
	$(SYNTH_SCRIPT) default build/synth/default

synth-pnr:
	$(SYNTH_SCRIPT) pnr build/synth/pnr

# PROTOCOL MODELS (outside CI)
model:
	model/run.sh

clean:
	rm -rf build
