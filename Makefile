# Benalla-PRP build and verification targets.
SHELL := /bin/bash
PYTHON ?= python3
JOBS ?= $(shell nproc)
BUILDS := default pnr min max

include tools/tools.mk

.PHONY: ci lint lint-docs test regress test-long test-seconds elab model formal formal-ci coverage coverage-full coverage-pick mutants mutants-ci synth synth-pnr \
  synth-check pnr eq eq-stages eq-reset gate gate-pnr clean

# Every stage runs, even after an earlier one failed, and make ci fails if any
# stage did. Lint and elaboration run side by side, as each of their steps
# takes one core. The proof jobs are single solver processes, so they run
# beside make coverage, whose C++ build of the top-level model holds one core
# for most of its time. Their output is printed when coverage has ended.
CI_FORMAL_PROCESSES ?= $(shell echo $$(( $(JOBS) / 4 > 1 ? $(JOBS) / 4 : 1 )))

ci:
	@mkdir -p build/ci; rm -f build/ci/summary.txt; failed=""; \
	stage() { \
	  name=$$1; shift; start=$$SECONDS; echo "=== make $$name"; \
	  if "$$@"; then result=pass; else result=FAIL; failed="$$failed $$name"; fi; \
	  printf '%-22s %-5s %6d s\n' "$$name" $$result $$((SECONDS - start)) >> build/ci/summary.txt; \
	  echo "=== make $$name: $$result after $$((SECONDS - start)) s"; \
	  [ $$result = pass ]; \
	}; \
	stage "lint elab" $(MAKE) --no-print-directory -k -j$(JOBS) --output-sync=target lint elab; \
	stage test $(MAKE) --no-print-directory test; \
	( failed=""; stage formal $(MAKE) --no-print-directory formal \
	  FORMAL_PROCESSES=$(CI_FORMAL_PROCESSES) ) > build/ci/formal.log 2>&1 & formal_pid=$$!; \
	stage coverage $(MAKE) --no-print-directory coverage; \
	wait $$formal_pid || failed="$$failed formal"; \
	cat build/ci/formal.log; \
	stage mutants-ci $(MAKE) --no-print-directory mutants-ci; \
	echo "=== make ci"; cat build/ci/summary.txt; \
	if [ -n "$$failed" ]; then echo "failed:$$failed"; exit 1; fi

# LINT
# The documents are parsed with warnings as errors, so a table that does not
# render fails the target.
DOCS := README.rst $(wildcard doc/*.rst)

lint: $(BUILDS:%=lint-%) lint-docs

lint-docs:
	$(PYTHON) dv/scripts/check_docs.py $(DOCS)

# slang reads each build a second time with the bound checkers, so that the
# bind files and checkers are held to the same rules.
lint-%:
	verilator --lint-only -Wall -f rtl/build/$*.f --top-module bnl_top
	slang -f rtl/build/$*.f --top bnl_top -Werror
	slang -f rtl/build/$*.f -f rtl/bnl_checkers.f --top bnl_top -Werror

# SIMULATION
# Every test ends on its own cycle watchdog. The wall-clock limit only guards
# against a hung simulator, so it is set well above the longest test on a
# loaded machine (top_skew_full took 907 s on two jobs of a machine shared
# with other jobs).
TEST_WALL_LIMIT ?= 3600

# top_seq_wrap_twice sends about 117 times the frames of top_seq_wrap, so at
# the rate that test showed under load it needs well over an hour.
TEST_LONG_WALL_LIMIT ?= 14400

# make test runs the lines of dv/*/tests.list that carry no run=regress mark,
# the selection of CI. make regress runs every line of every list, those of
# dv/*/tests_long.list included, in its own build folder.
test:
	$(TEST_RUNNER) --jobs $(JOBS) --timeout $(TEST_WALL_LIMIT)

regress:
	$(TEST_RUNNER) --jobs $(JOBS) --regress --build build/regress --timeout $(TEST_LONG_WALL_LIMIT)

# Long runs of dv/*/tests_long.list, outside CI
test-long:
	$(TEST_RUNNER) --jobs $(JOBS) --long --timeout $(TEST_LONG_WALL_LIMIT)

# Per-test CPU seconds of the last make regress, which order the queue of a
# fresh build folder
test-seconds:
	$(PYTHON) -c 'import json; seconds = json.load(open("build/regress/cpu_seconds.json")); \
	  seconds = {"_written_by": "make test-seconds, from build/regress/cpu_seconds.json of a make regress run", **seconds}; \
	  open("dv/test_seconds.json", "w").write(json.dumps(seconds, indent=1) + "\n")'

test-%:
	$(TEST_RUNNER) --jobs $(JOBS) $*

# ELABORATION
elab:
	$(foreach build,$(ELAB_BUILDS),$(call elab_build,$(build)) &&) true

# MUTANTS (deliberate test bugs applied to copies)
# MUTANTS_OUT_OF_CI names rows that make mutants-ci leaves out. The two waived
# rows (dv/mutants/waivers.tsv) are left out, because their outcome cannot fail
# the run: a waived survivor passes and so would a kill. They run every test of
# their column, a fifth of the stage. make mutants runs them.
MUTANTS_OUT_OF_CI ?= M20,M27

# Both first check that every row's old text stands at its line, which fails in
# seconds after an RTL change that moved a line (run.py --renumber follows it).
mutants:
	$(PYTHON) dv/mutants/run.py --check
	$(PYTHON) dv/mutants/run.py --jobs $(JOBS) --timeout $(TEST_WALL_LIMIT)

mutants-ci:
	$(PYTHON) dv/mutants/run.py --check
	$(PYTHON) dv/mutants/run.py --jobs $(JOBS) --timeout $(TEST_WALL_LIMIT) --exclude $(MUTANTS_OUT_OF_CI)

# FORMAL
# Every proof job runs its default tasks under a wall-clock limit. A job passes
# only when the proof tool exits with 0 and every task reports PASS, so a
# failed, undecided or unfinished proof fails the target. Each task's status,
# mode and depth are printed below its job: depth is the induction length of a
# prove task and the bound of a bmc or cover task.
# The proof tool's work folders hold copies named config.sby, which are no jobs.
FORMAL_JOBS := $(sort $(shell find dv/formal dv/tables/formal -name '*.sby' ! -name config.sby))
# The limit per job is 2,400 s. In make ci the jobs run beside the coverage
# run with one solver process on six or fewer cores, and there the table job
# (four tasks, about 330 s alone) ran past 900 s with its three proofs passed
# and its cover task unfinished.
FORMAL_TIME_LIMIT ?= 2400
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
	  tasks=""; \
	  for task in $$(cd $$dir && sby --dumpdefaults $$name.sby); do \
	    work=$$dir/$${name}_$$task; \
	    grep -q '^PASS' $$work/status 2>/dev/null || result=fail; \
	    tasks="$$tasks$$(printf '\n  %s: %s, mode %s, depth %s' $$task \
	      "$$(cut -d' ' -f1 $$work/status 2>/dev/null || echo 'no status')" \
	      "$$(sed -n 's/^mode //p' $$work/config.sby 2>/dev/null)" \
	      "$$(sed -n 's/^depth //p' $$work/config.sby 2>/dev/null)")"; \
	  done; \
	  [ $$status -ne 124 ] || result="time-out after $(FORMAL_TIME_LIMIT) s"; \
	  echo "$$job: $$result (exit $$status, $$((SECONDS - start)) s)$$tasks"; \
	  if [ "$$result" != pass ]; then failed=1; grep -E 'summary|DONE' $$log | tail -n 20; fi; \
	done; \
	exit $$failed

formal-ci: formal

# LINE, BRANCH AND COVER-POINT COVERAGE
# One model per testbench, shared by its tests. Each model is compiled with
# COVERAGE_JOBS jobs, and its tests start on COVERAGE_JOBS runners as soon as
# it is built. Leaving a test out can only lower the figures.
# - The floor is taken on the default build. The max build reads the same RTL
#   files at other sizes, and make test runs its tests in the simulator, so it
#   is not built for coverage. The min build is, because its 1,024 drop
#   entries are the cheapest way to a full drop table in each HSR mode, which
#   three cover points need.
# - The full skew test alone runs longer under coverage than the rest of the
#   flow.
# - Two long runs repeat the body of a test that stays in the coverage run, at
#   another setting: the LAN B failure with the leak audit every 1,000 cycles,
#   and the worst decision-pipeline load with one source for both LANs. How
#   much coverage they add alone has not been measured.
COVERAGE_JOBS ?= $(JOBS)
COVERAGE_BUILD ?= build/coverage
# make coverage runs the tests of dv/coverage_tests.list, which coverage_pick.py
# picked from the per-test data of a make coverage-full run so that they reach
# the same lines, branches and cover points. The list's first lines give what
# the pick loses against every test, and make coverage-pick writes it afresh
# after tests or RTL have changed.
COVERAGE_TESTS ?= dv/coverage_tests.list
# Tests added by hand after the last pick, each with its reason.
COVERAGE_ADDED ?= dv/coverage_tests_added.list
COVERAGE_SKIP_FOLDERS ?= top_max
COVERAGE_SKIP ?= top_skew_full
COVERAGE_SKIP_LONG ?= top_lan_b_fail_live_audit top_worst_rate_shared
# Tests that fail under Verilator alone are reported without failing the run.
# Each stands in doc/verification.rst under Known issues.
COVERAGE_KNOWN_FAILURES ?=

coverage:
	$(PYTHON) dv/scripts/coverage.py --jobs $(COVERAGE_JOBS) --build $(COVERAGE_BUILD) \
	  $(COVERAGE_TESTS:%=--tests-file %) $(if $(COVERAGE_TESTS),$(COVERAGE_ADDED:%=--tests-file %)) \
	  $(COVERAGE_SKIP:%=--skip %) $(COVERAGE_SKIP_LONG:%=--skip %) \
	  $(COVERAGE_SKIP_FOLDERS:%=--skip-folder %) \
	  $(COVERAGE_KNOWN_FAILURES:%=--known-failure %)

# Every test of the coverage run, and the pick from its data (outside CI)
coverage-full:
	$(MAKE) --no-print-directory coverage COVERAGE_TESTS= COVERAGE_BUILD=build/coverage_full

coverage-pick:
	$(PYTHON) dv/scripts/coverage_pick.py --run build/coverage_full --output $(COVERAGE_TESTS)

# SYNTHESIS AND LAYOUT (outside CI)
synth:
	$(SYNTH_SCRIPT) default build/synth/default

synth-pnr:
	$(SYNTH_SCRIPT) pnr build/synth/pnr

# No combinational path may run from an input pin to an output pin of a
# netlist that make synth or make synth-pnr wrote.
SYNTH_CHECK_BUILDS ?= pnr default
synth-check:
	set -e; for build in $(SYNTH_CHECK_BUILDS); do \
	  NETLIST=build/synth/$$build/bnl_top.v sta -no_init -no_splash -exit syn/pin_to_pin.tcl \
	    | grep -v '^Warning 1212' | tee build/synth/$$build/pin_to_pin.log; \
	  test $${PIPESTATUS[0]} -eq 0; done

# Units of the place-and-route build, each laid out alone, smallest first.
# PNR_UNITS may name a subset, as NAME:MODULE of the hierarchical netlist. The
# module names with a suffix are the variants that synthesis writes of a
# module with more than one set of parameters. A third field names modules
# whose instances stay out of the unit, their nets becoming its ports. The
# decision pipeline is laid out so, without its three hashed tables, which are
# units of their own, and bnl_top without any unit, which leaves its reset
# registers and glue logic (top). The proxy table is laid out at full
# size (PNR_FULL_UNITS), where its array maps onto RAM macros and it has fewer
# cells than at the reduced size. The forwarding unit is too, but its full-size
# run did not route clean in three attempts, so it stays at the reduced size.
PNR_KEPT_MODULES := bnl_port bnl_tsu bnl_ingress bnl_bufmgr bnl_decide bnl_hash_table bnl_fwd \
  bnl_editor bnl_sup bnl_mgmt
PNR_TOP_APART := bnl_port,bnl_tsu,bnl_ingress,bnl_bufmgr,bnl_decide,bnl_fwd,bnl_editor,bnl_sup,bnl_mgmt
PNR_UNITS ?= top:bnl_top:$(PNR_TOP_APART) tsu:bnl_tsu sup:bnl_sup ingress:bnl_ingress port_lan:bnl_port__601e9316 \
  port_interlink:bnl_port__a11cab5d editor:bnl_editor mgmt:bnl_mgmt \
  drop_table:bnl_hash_table__767cb4bf bufmgr:bnl_bufmgr fwd:bnl_fwd \
  node_table:bnl_hash_table__9a0b3a11 decide:bnl_decide:bnl_hash_table
PNR_FULL_UNITS ?= proxy_table_full:bnl_hash_table__3031a82d

# The layout sign-off: the units' layouts and report checks, the equivalence of
# every routed unit with its RTL, and the netlist that the units were cut from
# in the netlist simulation. Every step runs, and any failure fails the target.
pnr:
	$(SYNTH_SCRIPT) pnr build/synth/units $(PNR_KEPT_MODULES)
	$(SYNTH_SCRIPT) default build/synth/units_full $(PNR_KEPT_MODULES)
	status=0; \
	$(PNR_SCRIPT) build/synth/units/bnl_top.v $(PNR_UNITS) || status=1; \
	$(PNR_SCRIPT) build/synth/units_full/bnl_top.v $(PNR_FULL_UNITS) || status=1; \
	$(MAKE) --no-print-directory eq || status=1; \
	$(GATE_SCRIPT) pnr build/synth/units/bnl_top.v build/gate/units || status=1; \
	exit $$status

# Each routed unit of make pnr against its RTL, as
# NAME:MODULE[:PARAMETER=VALUE,..[:BOX,..]]. Both LAN ports share one netlist,
# which is checked at the parameters of each. The hashed tables take the sizes
# that the decision pipeline gives them in their build, and the units of
# PNR_FULL_UNITS are checked against the full-size build. The decision
# pipeline is checked with its tables as black boxes, and the top with every
# unit as one, compared at their pins.
EQ_PNR_DIR ?= build/pnr
EQ_UNITS ?= top:bnl_top::$(PNR_TOP_APART) tsu:bnl_tsu sup:bnl_sup ingress:bnl_ingress \
  port_lan:bnl_port__601e9316:PortIndex=0 port_lan:bnl_port__601e9316:PortIndex=1 \
  port_interlink:bnl_port__a11cab5d:PortIndex=2 editor:bnl_editor mgmt:bnl_mgmt \
  drop_table:bnl_hash_table__767cb4bf:Entries=1024,KeyW=72,PayloadW=3,WriteDelay=13,StaleKeyW=64,ReportDamaged=0 \
  bufmgr:bnl_bufmgr fwd:bnl_fwd \
  node_table:bnl_hash_table__9a0b3a11:Entries=256,KeyW=48,PayloadW=182,WriteDelay=11,StaleKeyW=0 \
  decide:bnl_decide::bnl_hash_table
EQ_FULL_UNITS ?= proxy_table_full:bnl_hash_table__3031a82d:Entries=512,KeyW=48,PayloadW=16,WriteDelay=9,StaleKeyW=0,ReportDamaged=0
# The decision pipeline's proof takes the stages of make eq-stages as hints,
# made afresh for each run, because it gives no answer without them. The
# stages steer the search and change no claim. EQ_HINTED_UNITS names the units
# that take them.
EQ_HINTED_UNITS ?= $(filter decide:%,$(EQ_UNITS))
EQ_HINTS ?= build/synth/decide/stages
eq:
	rm -f build/eq/summary.txt
	status=0; \
	$(EQ_SCRIPT) $(EQ_PNR_DIR) $(filter-out $(EQ_HINTED_UNITS),$(EQ_UNITS)) || status=1; \
	if [ -n "$(EQ_HINTED_UNITS)" ]; then \
	  { $(MAKE) --no-print-directory eq-stages && \
	    EQ_HINTS=$(EQ_HINTS) $(EQ_SCRIPT) $(EQ_PNR_DIR) $(EQ_HINTED_UNITS); } || status=1; \
	fi; \
	EQ_BUILD=default $(EQ_SCRIPT) $(EQ_PNR_DIR) $(EQ_FULL_UNITS) || status=1; \
	exit $$status

# The decision pipeline synthesized alone, its tables as black boxes, for the
# stages that steer its proof. The stages of the synthesis that make pnr cuts
# the units from are too large to be read.
eq-stages:
	SYNTH_TOP=bnl_decide SYNTH_BOXES=bnl_hash_table SYNTH_STAGES=build/synth/decide/stages \
	  $(SYNTH_SCRIPT) pnr build/synth/decide

# The routed units from their resets rather than from power-up, with the first
# difference written as waves in build/eq_reset/NAME. Each unit's registers
# without reset must all be on syn/unreset_registers.txt first, so a unit that
# has not been traced fails on its own line. Its data outputs are compared
# only with their valid, as syn/eq_reset_outputs.txt lists them.
# The top's own logic takes a third reset cycle, because its registers are
# reset from the registered core reset.
EQ_RESET_UNITS ?= $(filter-out top:%,$(EQ_UNITS))
EQ_RESET_TOP_UNITS ?= $(filter top:%,$(EQ_UNITS))
EQ_RESET_WALL_SECONDS ?= 900
eq-reset:
	rm -f build/eq_reset/summary.txt
	status=0; \
	EQ_MODE=reset EQ_RESET_CYCLES=3 EQ_OUT=build/eq_reset EQ_WALL_SECONDS=$(EQ_RESET_WALL_SECONDS) \
	  $(EQ_SCRIPT) $(EQ_PNR_DIR) $(EQ_RESET_TOP_UNITS) || status=1; \
	EQ_MODE=reset EQ_RESET_CYCLES=2 EQ_OUT=build/eq_reset EQ_WALL_SECONDS=$(EQ_RESET_WALL_SECONDS) \
	  $(EQ_SCRIPT) $(EQ_PNR_DIR) $(EQ_RESET_UNITS) || status=1; \
	exit $$status

# NETLIST SIMULATION (outside CI, after the synthesis target of the same build)
# The main path both ways and the power-up check from unknown state.
gate:
	$(GATE_SCRIPT) default build/synth/default/bnl_top.v build/gate/default

gate-pnr:
	$(GATE_SCRIPT) pnr build/synth/pnr/bnl_top.v build/gate/pnr

# PROTOCOL MODELS (outside CI)
model:
	model/run.sh

clean:
	rm -rf build
