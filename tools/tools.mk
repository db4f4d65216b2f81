# Commands of the simulator and the synthesis tool. The rest of the build
# reaches them only through these variables.

SIM ?= poppy
SYNTH_TOOL ?= gatesyn

# Test run template, filled in per test by scripts/run_tests.py. {libs} names
# the macro models of a tiled build as library files (-v).
SIM_TEMPLATE = $(SIM) sim --timescale 1ns/1ps -f {rtl_f} -f {tb_f} {libs} --top {top} --seed {seed} --two-state=random:{seed} --two-state-module {dut} +TEST={test}

# SRAM macros of the default build, shared by the elaboration check and
# synthesis. A macro that the RTL uses and this list lacks stops the check.
SRAM_MACROS = \
  RM_IHPSG13_1P_1024x16_c2_bm_bist \
  RM_IHPSG13_1P_1024x32_c2_bm_bist \
  RM_IHPSG13_1P_1024x64_c2_bm_bist \
  RM_IHPSG13_1P_2048x64_c2_bm_bist \
  RM_IHPSG13_1P_4096x16_c3_bm_bist \
  RM_IHPSG13_2P_256x32_c2_bm_bist \
  RM_IHPSG13_2P_1024x32_c2_bm_bist
SRAM_MODELS = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram/verilog

# Concurrent forms of the formal properties in the simulator. The top level
# starts from random two-state values, as in the tests, because its RAM rows
# are unknown until initialization has written them.
FORMAL_SIM_CMD = $(SIM) sim --timescale 1ns/1ps -f formal/tb_fv.f --top tb_fv --seed 1 +seed=1 \
  --two-state=random:1 --two-state-module hm_psfp
FORMAL_SIM_FWD_CMD = $(SIM) sim --timescale 1ns/1ps -f formal/tb_fv_fwd.f --top tb_fv_fwd --seed 1 +seed=1 \
  --two-state=random:1
FORMAL_SIM_SEQREC_CMD = $(SIM) sim --timescale 1ns/1ps -f formal/tb_fv_seqrec.f --top tb_fv_seqrec --seed 1 \
  +seed=1 --two-state=random:1 --two-state-module hm_seqrec
FORMAL_SIM_ATS_CMD = $(SIM) sim --timescale 1ns/1ps -f formal/tb_fv_ats.f --top tb_fv_ats --seed 1 +seed=1 \
  --two-state=random:1 --two-state-module hm_ats
FORMAL_SIM_ENV_CMD = $(SIM) sim --timescale 1ns/1ps -f formal/tb_fv_env.f --top tb_fv_env --seed 1 +seed=1 \
  --two-state=random:1

# Elaboration check: no latch, loop, undriven or multiply driven net. The
# macro models are trusted and stay black boxes.
ELAB_CMD = $(SYNTH_TOOL) lint --top hm_psfp --rules chip --no-latches --portable \
  --ours $(SRAM_MODELS)/RM_IHPSG13_1P_core_behavioral_bm_bist.v \
  --ours $(SRAM_MODELS)/RM_IHPSG13_2P_core_behavioral_bm_bist_ideal.v \
  $(foreach macro,$(SRAM_MACROS),--ours $(SRAM_MODELS)/$(macro).v --blackbox $(macro)) \
  -f rtl/hm_psfp.f

# Synthesis of the full design at the slow corner
SYNTH_CMD = $(SYNTH_TOOL) tools/synth.tcl $(BUILD)/synth $(SRAM_MACROS)

# Layout sign-off of one block: synthesis, the router under the stock flow at
# the slow and fast corners, and the equivalence check of the routed netlist
PNR_BLOCK_CMD = tools/pnr_block.sh

# RTL of one block against the same block at an earlier revision, register by
# register
EQ_RTL_CMD = tools/eq_rtl.sh

# Netlist simulation of the full-size synthesis netlist, from X, with the
# PDK's cell and SRAM models and no timing checks
CELL_MODELS = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell/verilog/sg13g2_udp.v \
  $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell/verilog/sg13g2_stdcell.v
NETLIST_SIM_CMD = $(SIM) sim --timescale 1ns/1ps -nospecify -D NETLIST \
  rtl/hm_pkg.sv rtl/hm_gate_pkg.sv rtl/hm_meter_pkg.sv $(BUILD)/synth/hm_psfp.v $(CELL_MODELS) \
  $(SRAM_MODELS)/RM_IHPSG13_1P_core_behavioral_bm_bist.v \
  $(SRAM_MODELS)/RM_IHPSG13_2P_core_behavioral_bm_bist_ideal.v \
  $(foreach macro,$(SRAM_MACROS),$(SRAM_MODELS)/$(macro).v) \
  dv/top/tb_psfp_netlist.sv -f dv/top/tb_top.f --top tb_top --seed 1 +TEST=basic
