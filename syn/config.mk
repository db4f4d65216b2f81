# One block of the design, laid out from its synthesis netlist. The caller
# sets BLOCK (the module), BLOCK_NETLIST and SRAM_MACROS (the macros that the
# netlist may hold).

export DESIGN_NAME = $(BLOCK)
export DESIGN_NICKNAME = $(BLOCK)
export PLATFORM = ihp-sg13g2

SYN_DIR := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))

export SYNTH_NETLIST_FILES = $(BLOCK_NETLIST)
export VERILOG_FILES = $(BLOCK_NETLIST)
export SDC_FILE = $(SYN_DIR)hm_psfp.sdc

# SRAM MACROS
SRAM_DIR = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram
SRAM_MACROS ?= \
  RM_IHPSG13_1P_1024x16_c2_bm_bist \
  RM_IHPSG13_1P_2048x64_c2_bm_bist \
  RM_IHPSG13_1P_4096x16_c3_bm_bist \
  RM_IHPSG13_2P_256x32_c2_bm_bist \
  RM_IHPSG13_2P_1024x32_c2_bm_bist

export ADDITIONAL_LEFS = $(foreach m,$(SRAM_MACROS),$(SRAM_DIR)/lef/$(m).lef)
export ADDITIONAL_GDS = $(foreach m,$(SRAM_MACROS),$(SRAM_DIR)/gds/$(m).gds)
export ADDITIONAL_SLOW_LIBS = $(foreach m,$(SRAM_MACROS),$(SRAM_DIR)/lib/$(m)_slow_1p08V_125C.lib)
export ADDITIONAL_TYP_LIBS = $(foreach m,$(SRAM_MACROS),$(SRAM_DIR)/lib/$(m)_typ_1p20V_25C.lib)
export ADDITIONAL_FAST_LIBS = $(foreach m,$(SRAM_MACROS),$(SRAM_DIR)/lib/$(m)_fast_1p32V_m55C.lib)

# CORNERS
export CORNERS = slow fast
export HOLD_SLACK_MARGIN = 0.2
export TNS_END_PERCENT = 100

# FLOORPLAN
# Blocks with macros get more room for the channels between them, unless
# named here. The control block has over 4,000 pins, so its die is set by
# their number. The gate block decodes its engine state row far from the
# state macros, and those wires fit the clock only on the smaller die of 40%.
# The meter's outputs leave from registers that also sit near its macros,
# and the wires to the die edge are shorter on the die of 60%. The gate
# block places its cells at 0.50, because at 0.60 the read and forward
# registers of its state row crowded a narrow channel between two state
# macros, which the router could not clear. The sweep, the reset
# synchronizer and the initialization counter hold so few cells that only a
# low utilization gives them a core of over 100 um, which the power ring
# needs.
CORE_UTIL_hm_sweep = 4
CORE_UTIL_hm_reset = 4
CORE_UTIL_hm_init = 4
CORE_UTIL_hm_csr = 9
CORE_UTIL_hm_ingress = 60
CORE_UTIL_hm_meter = 60
CORE_UTIL_hm_gate = 40
CORE_UTIL_hm_psfp = 40
BLOCK_MACROS := $(shell grep -l -m1 'RM_IHPSG13_' $(BLOCK_NETLIST) 2>/dev/null)
export CORE_UTILIZATION = $(or $(CORE_UTIL_$(BLOCK)),$(if $(BLOCK_MACROS),30,40))
PLACE_DENSITY_hm_ingress = 0.70
PLACE_DENSITY_hm_gate = 0.50
export PLACE_DENSITY = $(or $(PLACE_DENSITY_$(BLOCK)),0.60)
export MACRO_PLACE_HALO = 20 20
export PDN_TCL = $(SYN_DIR)pdn.tcl

# ROUTING
# Signals stay on Metal2 to Metal5 in the top level too. Opening the top
# metals and spreading the cells made the macro placer set the macros of the
# top level in tighter fields, whose global route then failed.
export MAX_ROUTING_LAYER = Metal5

# PLACEMENT
export POST_GLOBAL_PLACE_TCL = $(SYN_DIR)macro_regs.tcl

# GLOBAL ROUTE
# The platform's wire values price Metal5 at 0.086 fF/um, and the extraction
# of the routed meter gives 0.144 fF/um on that layer. Repair after global
# route then left weak drivers and hold buffers on the long Metal5 wires from
# the meter's output registers over its state macros, which missed the
# output budget once routed. The blocks named here take the extracted value
# for global route and its repair (syn/route_rc.tcl). Sign-off reads the
# extraction in every block. The other blocks meet every target on the
# platform's values.
ROUTE_RC_hm_meter = 1
export PRE_GLOBAL_ROUTE_TCL = $(if $(ROUTE_RC_$(BLOCK)),$(SYN_DIR)route_rc.tcl)

# PINS
# The envelope's macros stand in columns against the left and right edges of
# its die. Its 1,024 latch inputs were placed on the left edge behind them and
# crowded the strip between edge and macros and the channels between the
# lowest macros, where the detailed route kept thousands of violations. Its
# pins now keep off the stretches of the edge behind macros.
PRE_IO_PLACEMENT_TCL_hm_envelope = $(SYN_DIR)pin_edges.tcl
export PRE_IO_PLACEMENT_TCL = $(PRE_IO_PLACEMENT_TCL_$(BLOCK))

# FINISH
# Fill cells alone, because the decap cells break rule M1.b. The wide ones
# keep the number of fill instances down, and with it the memory of the GDS
# merge, which took 0.7 kB for each fill instance.
export USE_FILL = 1
export FILL_CELLS = sg13g2_fill_1 sg13g2_fill_2 sg13g2_fill_4 sg13g2_fill_8
