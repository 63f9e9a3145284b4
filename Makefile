# Benalla-PRP build and verification targets.
SHELL := /bin/bash
PYTHON ?= python3
JOBS ?= $(shell nproc)
BUILDS := default pnr min max

include tools/tools.mk

.PHONY: ci lint test test-long elab model formal formal-ci coverage mutants mutants-ci synth synth-pnr clean

# Units whose planted faults are all caught or waived. The management block
# joins when a test catches its survivor.
MUTANT_UNITS_CI ?= cdc,bufmgr,tables,fwd,editor,sup

ci: lint test elab formal-ci mutants-ci

# LINT
lint: $(BUILDS:%=lint-%)

lint-%:
	verilator --lint-only -Wall -f rtl/build/$*.f --top-module bnl_top
	slang -f rtl/build/$*.f --top bnl_top -Werror

# SIMULATION
test:
	$(TEST_RUNNER) --jobs $(JOBS)

# Long runs of dv/*/tests_long.list, outside CI
test-long:
	$(TEST_RUNNER) --jobs $(JOBS) --long --timeout 3600

test-%:
	$(TEST_RUNNER) --jobs $(JOBS) $*

# ELABORATION
elab:
	$(foreach build,$(ELAB_BUILDS),$(call elab_build,$(build)) &&) true

# MUTANTS (deliberate test bugs applied to copies)
mutants:
	$(PYTHON) dv/mutants/run.py --jobs $(JOBS)

mutants-ci:
	$(PYTHON) dv/mutants/run.py --jobs $(JOBS) --units $(MUTANT_UNITS_CI)

# FORMAL
# Every proof job runs its default tasks under a wall-clock limit. A job passes
# only when the proof tool exits with 0 and every task reports PASS, so a
# failed, undecided or unfinished proof fails the target.
FORMAL_JOBS := $(sort $(shell find dv -name '*.sby'))
FORMAL_TIME_LIMIT ?= 300
FORMAL_PROCESSES ?= 2

formal:
	@mkdir -p build/formal; failed=0; \
	[ -n "$(FORMAL_JOBS)" ] || { echo "no proof jobs found"; exit 1; }; \
	for job in $(FORMAL_JOBS); do \
	  dir=$$(dirname $$job); name=$$(basename $$job .sby); log=build/formal/$$name.log; \
	  start=$$SECONDS; \
	  (cd $$dir && timeout -k 10 $(FORMAL_TIME_LIMIT) sby -j $(FORMAL_PROCESSES) -f $$name.sby) > $$log 2>&1; \
	  status=$$?; result=pass; \
	  [ $$status -eq 0 ] || result=fail; \
	  for task in $$(cd $$dir && sby --dumpdefaults $$name.sby); do \
	    grep -q '^PASS' $$dir/$${name}_$$task/status 2>/dev/null || result=fail; \
	  done; \
	  [ $$status -ne 124 ] || result="time-out after $(FORMAL_TIME_LIMIT) s"; \
	  echo "$$job: $$result (exit $$status, $$((SECONDS - start)) s)"; \
	  if [ "$$result" != pass ]; then failed=1; grep -E 'summary|DONE' $$log | tail -n 20; fi; \
	done; \
	exit $$failed

formal-ci: formal

# LINE, BRANCH AND COVER-POINT COVERAGE (outside CI, the top-level build is long)
coverage:
	$(PYTHON) dv/scripts/coverage.py --jobs $(JOBS)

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
