# Commands of the simulator, synthesis, layout and equivalence tools.
# Every target of the top Makefile that needs one of them goes through here.

SIMULATOR := poppy
SYNTHESIS := gatesyn
LAYOUT := laypnr
EQUIVALENCE := eqcheck

# make test
TEST_RUNNER := $(PYTHON) tools/run_tests.py

# make elab: read the whole design, refuse latches, loops, undriven and multiply driven nets,
# and fail on every warning after which simulation and the netlist can differ. The design
# is read as simulated and again with the RAM macros, as synthesis reads it.
# The clock-gate wrapper holds the only intended latch, so it stays a black box.
ELAB_BUILDS ?= default pnr
define elab_build
	tools/elab.sh $(1) build/elab/$(1)
endef

# make synth and make pnr
SYNTH_SCRIPT := tools/synth.sh
