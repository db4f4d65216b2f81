include tools/tools.mk

RTL_F := rtl/hm_psfp.f
TEST_LISTS := dv/tests_unit.list dv/tests_top.list dv/tests_tiles.list
SIM_LISTS ?= $(TEST_LISTS)
BUILD := build
JOBS ?= $(shell nproc)
BUILD_JOBS ?= $(JOBS)

.PHONY: all ci lint lint-verilator lint-slang test elab mutants mutants-draw mutants-try vlt coverage synth formal formal-sim formal-eq \
  pnr pnr-blocks pnr-report pnr-top pnr-top-paths netlist-sim clean

all: ci

# Every check runs in one make with JOBS slots, coverage included, and the
# scripts take the jobs of their tests, builds and mutants from the same slots
# through make's jobserver. With -k every step runs to its end and reports.
# Make starts the steps in this order, the longest first. The top-level tests
# run once, in the coverage build, which gives their verdicts as well, so the
# simulator runs the unit and tiled lists only. The closing line sums the
# tests of both.
CI_STEPS := coverage formal test mutants lint elab
CI_SIM_LISTS := dv/tests_unit.list dv/tests_tiles.list
CI_COUNTS := $(BUILD)/test/counts $(BUILD)/coverage/counts

ci:
	rm -f $(CI_COUNTS)
	$(MAKE) -k -j$(JOBS) $(CI_STEPS) SIM_LISTS='$(CI_SIM_LISTS)'; status=$$?; \
	  python3 scripts/ci_total.py $(CI_COUNTS); total=$$?; \
	  test $$status -eq 0 && test $$total -eq 0

lint: lint-verilator lint-slang

lint-verilator:
	verilator --lint-only -Wall --top-module hm_psfp -f $(RTL_F)

lint-slang:
	slang --top hm_psfp -f $(RTL_F)

test:
	python3 scripts/run_tests.py --template '$(SIM_TEMPLATE)' --rtl $(RTL_F) \
	  --lists $(SIM_LISTS) --out $(BUILD)/test --jobs $(JOBS) $(if $(ONLY),--only $(ONLY)) \
	  --sram-models '$(SRAM_MODELS)'

elab:
	@test -n "$(PDK_ROOT)" || { echo "PDK_ROOT is not set: the elaboration check needs the SRAM macro models"; exit 1; }
	$(ELAB_CMD)

mutants:
	python3 scripts/mutants.py run --template '$(SIM_TEMPLATE)' --table dv/mutants.tsv --lists $(TEST_LISTS) \
	  --out $(BUILD)/mutants --jobs $(JOBS)

mutants-draw:
	python3 scripts/mutants.py draw --table dv/mutants.tsv $(if $(FILES),--files $(FILES))

# Chosen rows against the given tests, to find the test that catches each
mutants-try:
	@test -n "$(IDS)" || { echo "IDS must name the rows to run"; exit 1; }
	python3 scripts/mutants.py run --template '$(SIM_TEMPLATE)' --table dv/mutants.tsv --lists $(TEST_LISTS) \
	  --out $(BUILD)/mutants --jobs $(JOBS) --ids $(IDS) $(if $(TESTS),--test $(TESTS))

# Verilator build of every testbench, one run of each
vlt:
	python3 scripts/vlt_build.py --rtl $(RTL_F) --lists $(TEST_LISTS) --out $(BUILD)/vlt --jobs $(JOBS) \
	  --build-jobs $(BUILD_JOBS) $(if $(ONLY),--only $(ONLY)) --sram-models '$(SRAM_MODELS)' --reference $(BUILD)/test

# Formal proofs at small sizes; a task that ends in FAIL, UNKNOWN or ERROR fails make
FORMAL_TASKS := \
  hm_arbiter.prove hm_arbiter.cover \
  hm_ingress_fifo.d2_prove hm_ingress_fifo.d3_prove hm_ingress_fifo.d4_prove \
  hm_ingress_fifo.d4_cover \
  hm_ingress.d2_prove hm_ingress.d4_prove hm_ingress.cover hm_ingress.reset_ready \
  hm_stats.rows2_bmc hm_stats.rows4_bmc hm_stats.rows2_cover hm_stats.rows4_cover \
  hm_stats.rows2_prove hm_stats.rows4_prove \
  hm_order.prove hm_order.reset hm_order.cover \
  hm_sid_row_ok.m18_prove hm_sid_row_ok.m18_cover eq_meter_fwd.m19_prove eq_meter.m19_env
FORMAL_TASKS += hm_meter.prove hm_meter.bmc hm_meter.full hm_meter.cover
FORMAL_TASKS += hm_gate_octets.prove hm_gate_octets.bmc hm_gate_octets.result hm_gate_octets.cover
FORMAL_TASKS += hm_ecc.prove
FORMAL_TASKS += hm_seqrec.prove hm_seqrec.step hm_seqrec.fwd hm_seqrec.bmc hm_seqrec.cover
FORMAL_TASKS += hm_ats.fwd hm_ats.time hm_ats.step hm_ats.lemmas_max hm_ats.lemmas_bound hm_ats.lemmas_floor \
  hm_ats.lemmas_res hm_ats.lemmas_ceil hm_ats.cover
FORMAL_TASKS += hm_envelope.bucket hm_envelope.sat_stage hm_envelope.sat_stage_products \
  hm_envelope.saturation_cover hm_envelope.fwd_time hm_envelope.fwd_c4 hm_envelope.fwd_c3 hm_envelope.fwd_c2 \
  hm_envelope.fwd_c1 hm_envelope.fwd_e4 hm_envelope.fwd_e3 hm_envelope.fwd_e2 hm_envelope.fwd_e1

EQY_TASKS := eqy_m64 eqy_m65

# The slowest tasks start first, so that none of them is left to run alone
# at the end of make ci
FORMAL_FIRST := hm_stats.rows2_bmc hm_ats.fwd hm_gate_octets.bmc hm_gate_octets.prove
formal: $(addprefix formal-,$(FORMAL_FIRST) $(FORMAL_TASKS) $(EQY_TASKS)) formal-sim

# ABC hangs with a long TMPDIR. A task past the time limit fails like one
# that ends in FAIL or UNKNOWN.
FORMAL_TIMEOUT ?= 2400
$(addprefix formal-,$(FORMAL_TASKS)): formal-%:
	mkdir -p $(BUILD)/formal
	cd formal && TMPDIR=/tmp timeout $(FORMAL_TIMEOUT) \
	  sby -f -d ../$(BUILD)/formal/$* $(basename $*).sby $(subst .,,$(suffix $*))

# Planted faults shown equivalent by eqy. The mutant script writes the clean
# and the faulty copy of rtl/ side by side, and eqy compares the module that
# holds the line, with its submodules as black boxes where the fault stays
# outside them. Each config collects the module into one partition for sby,
# because the sat strategy on the default partitions passed m66, which the
# tests catch.
$(addprefix formal-,$(EQY_TASKS)): formal-eqy_%:
	python3 scripts/mutants.py apply --table dv/mutants.tsv --id $* --out $(BUILD)/formal/eqy_$*
	cd $(BUILD)/formal/eqy_$* && TMPDIR=/tmp timeout $(FORMAL_TIMEOUT) eqy -f -d run $(CURDIR)/formal/eqy_$*.eqy

# Bounded miters of planted meter faults against the meter (outside CI)
EQ_TASKS := m19_zero m20_zero m24_zero
formal-eq: $(addprefix formal-eq-,$(EQ_TASKS))
$(addprefix formal-eq-,$(EQ_TASKS)): formal-eq-%:
	mkdir -p $(BUILD)/formal
	cd formal && TMPDIR=/tmp sby -f -d ../$(BUILD)/formal/eq_$* eq_meter.sby $*

# The same properties as concurrent assertions in the simulator
formal-sim:
	$(FORMAL_SIM_FWD_CMD)
	$(FORMAL_SIM_CMD)
	$(FORMAL_SIM_SEQREC_CMD)
	$(FORMAL_SIM_ATS_CMD)
	$(FORMAL_SIM_ENV_CMD)

# Line and branch coverage of the RTL over the unit and top-level tests. A
# unit named here must meet the targets by itself as well. hm_cfg_read counts
# in both units that use it, with the hits of both. The tiled
# top-level build stays out to save its builds and runs, and tb_hm_ram_tiles
# in the unit list covers the RAM tiling.
COVER_LISTS := dv/tests_unit.list dv/tests_top.list
COVER_UNITS := recovery=rtl/hm_seqrec*.sv,rtl/hm_cfg_read.sv ats=rtl/hm_ats*.sv,rtl/hm_cfg_read.sv \
  envelope=rtl/hm_envelope*.sv
coverage:
	python3 scripts/coverage.py --rtl $(RTL_F) --lists $(COVER_LISTS) --out $(BUILD)/coverage \
	  --waivers dv/coverage_waivers.txt --jobs $(JOBS) --build-jobs $(BUILD_JOBS) \
	  --sram-models '$(SRAM_MODELS)' --reference $(BUILD)/test $(addprefix --unit ,$(COVER_UNITS)) \
	  $(if $(ONLY),--only $(ONLY))

synth:
	mkdir -p $(BUILD)/synth
	$(SYNTH_CMD)

# LAYOUT SIGN-OFF
# Every block is laid out on its own from the same configuration and
# constraints (syn/config.mk, syn/hm_psfp.sdc), at the sizes of the top
# level, which PNR_PARAMS_BLOCK gives where they differ from the defaults of
# the module. hm_gate alone is laid out at reduced table sizes, see
# syn/README.rst. The two instances of hm_sweep are laid out at their own
# sizes, the scrubber under the name hm_scrub (PNR_MODULE_BLOCK). The longest
# layouts come first, so that none of them is left to run alone at the end.
PNR_BLOCKS ?= hm_sid hm_envelope hm_stats hm_filter hm_meter hm_gate hm_ingress hm_seqrec hm_ats \
  hm_action hm_csr hm_ecc_log hm_init hm_reset hm_sweep hm_scrub
PNR_PARAMS_hm_gate = GATES=16
PNR_PARAMS_hm_reset = UNITS=15
PNR_PARAMS_hm_ecc_log = SOURCES=8
PNR_PARAMS_hm_sweep = ROWS=1024,PERIOD=64
PNR_PARAMS_hm_scrub = ROWS=4096,PERIOD=256
PNR_MODULE_hm_scrub = hm_sweep
PNR_DIR = $(BUILD)/pnr
PNR_CORES ?= 4
PNR_JOBS ?= 2

# Every block is tried, and the report runs even when one fails
pnr: netlist-sim
	$(MAKE) -k pnr-blocks; blocks=$$?; \
	  python3 scripts/pnr_report.py --dir $(PNR_DIR) $(PNR_BLOCKS); report=$$?; \
	  test $$blocks -eq 0 && test $$report -eq 0

# PNR_JOBS layouts at a time of PNR_CORES cores each, whatever -j says. The
# largest unit layout takes about 3 GB, so two fit a machine of 8 cores and
# 16 GB.
pnr-blocks:
	$(MAKE) -k -j$(PNR_JOBS) $(addprefix pnr-block-,$(PNR_BLOCKS))

# The flow is a make of its own, whose rules fail under the job server of a
# parallel make, so it starts with no flags of this one
pnr-block-%:
	MAKEFLAGS= NUM_CORES=$(PNR_CORES) $(PNR_BLOCK_CMD) $(or $(PNR_MODULE_$*),$*) $(or $(PNR_PARAMS_$*),-) $(PNR_DIR)/$* \
	  $(SRAM_MACROS)

# Fails on a missing report, section or unparsed line, or a target not met
pnr-report:
	python3 scripts/pnr_report.py --dir $(PNR_DIR) $(PNR_BLOCKS)

# Full-size layout of the top level with the chip port budgets (outside make
# pnr). Synthesis keeps the units of PNR_TOP_UNITS as modules, so that the
# routed netlist is proved equal to the RTL one unit at a time, and the rest
# of the top level goes with each of them. hm_sweep has two instances of
# different sizes and stays in the logic of the top level. The worst path
# between every pair of units goes to unit_paths.rpt.
PNR_TOP_UNITS ?= hm_action hm_csr hm_filter hm_stats hm_meter hm_envelope hm_ingress hm_sid hm_gate hm_seqrec

pnr-top:
	NUM_CORES=$(PNR_CORES) PNR_UNIT_PATHS=1 PNR_UNITS="$(PNR_TOP_UNITS)" \
	  $(PNR_BLOCK_CMD) hm_psfp - $(PNR_DIR)/hm_psfp $(SRAM_MACROS); status=$$?; \
	  python3 scripts/pnr_report.py --dir $(PNR_DIR) hm_psfp && test $$status -eq 0

# The paths between units again, on the top-level layout already made
pnr-top-paths:
	NUM_CORES=$(PNR_CORES) PNR_UNIT_PATHS=only \
	  $(PNR_BLOCK_CMD) hm_psfp - $(PNR_DIR)/hm_psfp $(SRAM_MACROS)

# RTL of one block against the same block at revision BASE, register by
# register, for a change that must keep every cycle (outside CI)
eq-rtl-%:
	@test -n "$(BASE)" || { echo "BASE must name the revision to compare with"; exit 1; }
	NUM_CORES=$(JOBS) $(EQ_RTL_CMD) $(or $(PNR_MODULE_$*),$*) $(or $(PNR_PARAMS_$*),-) $(BASE) $(BUILD)/eq_rtl/$* $(SRAM_MACROS)

# The full-size synthesis netlist in the top-level testbench
netlist-sim: synth
	$(NETLIST_SIM_CMD) > $(BUILD)/netlist_sim.log 2>&1; status=$$?; \
	  cat $(BUILD)/netlist_sim.log; \
	  test $$status -eq 0 && grep -q '^TEST PASSED basic' $(BUILD)/netlist_sim.log

clean:
	rm -rf $(BUILD)
