GFBC_SYN_DIR := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))
GFBC_ROOT := $(patsubst %/,%,$(dir $(GFBC_SYN_DIR)))
GFBC_SRAM := $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram

# unit to build and its parameters, the whole design by default
GFBC_UNIT ?= gfbc_top
GFBC_PARAMS ?=

export DESIGN_NAME = $(GFBC_UNIT)
export DESIGN_NICKNAME = gfbc
export PLATFORM = ihp-sg13g2

# synthesis file list and macros of the codec or the reprojection engine
ifneq ($(filter gfbc_reproject%,$(GFBC_UNIT)),)
GFBC_FILE_LIST := rtl/reproject/reproject_syn.f
GFBC_MACROS = RM_IHPSG13_1P_1024x64_c2_bm_bist \
              RM_IHPSG13_1P_1024x32_c2_bm_bist \
              RM_IHPSG13_1P_64x64_c2_bm_bist
else
GFBC_FILE_LIST := rtl/gfbc_syn.f
GFBC_MACROS = RM_IHPSG13_1P_512x64_c2_bm_bist \
              RM_IHPSG13_1P_512x32_c2_bm_bist \
              RM_IHPSG13_1P_256x64_c2_bm_bist
endif

# sources of the synthesis file list, macro models excluded
GFBC_SOURCES := $(shell cd $(GFBC_ROOT) && \
  list_sources() { while read -r first second; do \
    if [ "$$first" = "-f" ]; then list_sources < "$$second"; \
    elif [ -n "$$first" ]; then echo "$(GFBC_ROOT)/$$first"; fi; \
  done; }; list_sources < $(GFBC_FILE_LIST))

export VERILOG_FILES = $(GFBC_SOURCES)
export SDC_FILE = $(GFBC_SYN_DIR)/constraints.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc

export ADDITIONAL_LEFS = $(foreach macro,$(GFBC_MACROS),$(GFBC_SRAM)/lef/$(macro).lef)
export ADDITIONAL_GDS = $(foreach macro,$(GFBC_MACROS),$(GFBC_SRAM)/gds/$(macro).gds)
export ADDITIONAL_SLOW_LIBS = $(foreach macro,$(GFBC_MACROS),$(GFBC_SRAM)/lib/$(macro)_slow_1p08V_125C.lib)
export ADDITIONAL_TYP_LIBS = $(foreach macro,$(GFBC_MACROS),$(GFBC_SRAM)/lib/$(macro)_typ_1p20V_25C.lib)
export ADDITIONAL_FAST_LIBS = $(foreach macro,$(GFBC_MACROS),$(GFBC_SRAM)/lib/$(macro)_fast_1p32V_m55C.lib)
export ADDITIONAL_LIBS = $(ADDITIONAL_TYP_LIBS)

export CORNERS = slow fast

# floorplan and power grid
# The relay at its default one-bit width and the fetch's event merge have a few dozen cells at
# most, and a core sized from the utilization is too narrow for the power straps, so they get
# the smallest core the straps fit. The palette's beat line has 9,362 ports, more than the pin
# slots on the edge of a core sized from its cells, so its die is sized for its ports. The
# transformed-row store holds nine macros and under 2,000 cells, and the macro placer finds
# no tiling of the macros and their halos in a core at 40 %.
ifneq ($(filter gfbc_block_relay gfbc_reproject_fetch_merge,$(GFBC_UNIT)),)
export DIE_AREA = 0 0 160 160
export CORE_AREA = 20 20 140 140
else ifeq ($(GFBC_UNIT),gfbc_palette_beats)
export DIE_AREA = 0 0 2400 2400
export CORE_AREA = 20 20 2380 2380
else ifeq ($(GFBC_UNIT),gfbc_reproject_transform_store)
export CORE_UTILIZATION = 15
else ifeq ($(GFBC_UNIT),gfbc_nearest_centroid)
export CORE_UTILIZATION = 30
else
export CORE_UTILIZATION = 40
endif
export CORE_MARGIN = 20
# The distance and compare tree of the nearest-centroid search left thousands of detailed
# routing violations at 40 % utilization and a density of 0.60, so it is spread wider. The
# transformed-row store packed its cells into the channels between its macros at 0.60, and
# global routing ended with overflow there.
ifeq ($(GFBC_UNIT),gfbc_nearest_centroid)
export PLACE_DENSITY = 0.45
else ifeq ($(GFBC_UNIT),gfbc_reproject_transform_store)
export PLACE_DENSITY = 0.30
else
export PLACE_DENSITY = 0.60
endif
export MACRO_PLACE_HALO = 40 40
# The SRAM macros block Metal1 to Metal4, and their power straps on Metal5 leave no track
# across them, so up to Metal5 no signal crosses a macro. With cells placed between stacked
# macros the global router found no path (the decoder's incremental reroute after a repair
# stopped with GRT-0183, and the ring ended congested over its macros), so the units that
# hold macros also route on TopMetal1 and TopMetal2, between the straps of the core grid.
GFBC_MACRO_UNITS := gfbc_assembler gfbc_decoder gfbc_reproject_ring gfbc_reproject_mesh \
                    gfbc_reproject_transform_store
ifneq ($(filter $(GFBC_MACRO_UNITS),$(GFBC_UNIT)),)
export MAX_ROUTING_LAYER = TopMetal2
endif
export PDN_TCL = $(GFBC_SYN_DIR)/pdn.tcl

# timing repair
export HOLD_SLACK_MARGIN = 0.2
export TNS_END_PERCENT = 100

# unit builds
# Timing repair after clock tree synthesis runs in syn/cts_repair.tcl in place of the
# flow's own, with room for hold buffers on up to 60 % of the instances. Register-dense
# units need more than the default 20 % to meet the 0.2 ns hold margin at the fast corner.
# Hold is repaired again after global routing to 0.4 ns (syn/grt_repair.tcl), because
# detailed routing and extraction lower hold slack at the SRAM data pins by about 0.3 ns.
ifneq ($(GFBC_UNIT),gfbc_top)
export VERILOG_TOP_PARAMS = $(GFBC_PARAMS)
export SKIP_CTS_REPAIR_TIMING = 1
export POST_CTS_TCL = $(GFBC_SYN_DIR)/cts_repair.tcl
export POST_GLOBAL_ROUTE_TCL = $(GFBC_SYN_DIR)/grt_repair.tcl
export GFBC_HOLD_BUFFER_PERCENT = 60
export GFBC_ROUTE_HOLD_MARGIN = 0.4
endif
