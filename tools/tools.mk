# Commands of the simulator, synthesis, layout and equivalence tools.
# Every target of the top Makefile that needs one of them goes through here.

SIMULATOR := poppy
SYNTHESIS := gatesyn
LAYOUT := laypnr
EQUIVALENCE := eqcheck

# make test
TEST_RUNNER := $(PYTHON) tools/run_tests.py

# make elab: read the whole design, refuse latches, loops, undriven and multiply driven nets.
# The clock-gate wrapper holds the only intended latch, so it stays a black box.
ELAB_BUILDS ?= default pnr
define elab_build
	$(SYNTHESIS) lint --top bnl_top --rules chip --no-latches --blackbox bnl_clock_gate \
	  -f rtl/build/$(1).f
endef

# make synth and make pnr
SYNTH_SCRIPT := tools/synth.sh

# make pnr
PNR_SCRIPT := tools/pnr.sh

# make eq
EQ_SCRIPT := tools/eq.sh
