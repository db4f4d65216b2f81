# Commands of the simulator and the synthesis tool. The rest of the build
# reaches them only through these variables.

SIM ?= poppy
SYNTH_TOOL ?= gatesyn

# Test run template, filled in per test by scripts/run_tests.py
SIM_TEMPLATE = $(SIM) sim --timescale 1ns/1ps -f {rtl_f} -f {tb_f} --top {tb} --seed {seed} --two-state=random:{seed} --two-state-module {dut} +TEST={test}

# Elaboration check: no latch, loop, undriven or multiply driven net
ELAB_CMD = $(SYNTH_TOOL) lint --top hm_psfp --rules chip --no-latches -f rtl/hm_psfp.f

# Synthesis of the full design at the slow corner
SYNTH_CMD = $(SYNTH_TOOL) tools/synth.tcl
