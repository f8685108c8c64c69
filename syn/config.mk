# ============================================================================
# config.mk : OpenROAD flow configuration of one slice, ASAP7
# ============================================================================

# SHN_SRC is the source tree to build (a snapshot of the repository made by
# syn/Makefile), and PNR_TOP the module to lay out.
SHN_SRC        ?= $(abspath $(dir $(DESIGN_CONFIG))/..)
SHN_SYN        := $(abspath $(dir $(DESIGN_CONFIG)))
PNR_TOP        ?= shn_llc_slice
PNR_NICKNAME   ?= $(PNR_TOP)

# ----------------------------------------------------------------------------
# Design
# ----------------------------------------------------------------------------
export PLATFORM             = asap7
export DESIGN_NAME          = $(PNR_TOP)
export DESIGN_NICKNAME      = $(PNR_NICKNAME)

export VERILOG_FILES        = $(addprefix $(SHN_SRC)/, \
                               $(shell sed -n 's/^\(rtl\/.*\.v\)$$/\1/p' $(SHN_SRC)/rtl/shn_llc_full.f)) \
                              $(SHN_SRC)/rtl/common/shn_ram_1rw_asap7.v \
                              $(SHN_SRC)/rtl/common/shn_ram_1r1w_asap7.v
export VERILOG_INCLUDE_DIRS = $(SHN_SRC)/rtl/include
export VERILOG_DEFINES      = -D SHN_ASAP7
export SDC_FILE             = $(SHN_SYN)/constraints.sdc
export SHN_SDC_FILE         = $(SDC_FILE)

# The input delays are moved to the latest clock sink before the timing
# repair of clock tree synthesis and of global routing.
export PRE_CTS_TCL          = $(SHN_SYN)/input_reference.tcl
export PRE_GLOBAL_ROUTE_TCL = $(SHN_SYN)/input_reference.tcl

# One slice of 64 KiB. The other values are those of the full build. A
# unit too large to route in one run has its own reduced set below, and the
# parameters a unit does not have are ignored.
SLICE_PNR_PARAMS             = NUM_SETS 64 NUM_WAYS 16 LINE_BYTES 64 NUM_CLIENTS 32 \
                               NUM_TRACKERS 48 PADDR_WIDTH 48 SHARERS_EN 1

PNR_PARAMS_shn_llc_trk       = NUM_SETS 64 NUM_WAYS 4 LINE_BYTES 64 NUM_CLIENTS 8 \
                               NUM_TRACKERS 6 PADDR_WIDTH 48 NUM_VBUFS 2
PNR_PARAMS_shn_llc_tp        = NUM_SETS 64 NUM_WAYS 8 LINE_BYTES 64 NUM_CLIENTS 8 \
                               NUM_TRACKERS 8 PADDR_WIDTH 48 NUM_VBUFS 2 SHARERS_EN 1
PNR_PARAMS_shn_llc_miss      = NUM_SETS 64 LINE_BYTES 64 NUM_TRACKERS 4 PADDR_WIDTH 48 \
                               NUM_VBUFS 2
PNR_PARAMS_shn_llc_data_bank = ROWS 512 CLIENT_W 5 SLOT_W 4 QUEUE_DEPTH 8
PNR_PARAMS_shn_llc_merge     = CLIENT_W 5
PNR_PARAMS_shn_llc_resp      = NUM_SETS 64 NUM_WAYS 16 LINE_BYTES 64 NUM_CLIENTS 32 \
                               NUM_TRACKERS 16 PADDR_WIDTH 48

# The translation units are past 40,000 cells at their defaults, so fewer
# entries are laid out. The GPU unit keeps its eight write entries, whose
# line store is its only macro array.
PNR_PARAMS_shn_mesi_tu       = NUM_SLICES 8 LINE_BYTES 64 PADDR_WIDTH 48 \
                               LINES_IN_FLIGHT 2 WB_DEPTH 1 DAT_DEPTH 4
PNR_PARAMS_shn_gpu_tu        = NUM_SLICES 8 LINE_BYTES 64 PADDR_WIDTH 48 \
                               MISS_ENTRIES 4 LOAD_ENTRIES 8 DAT_DEPTH 4

PNR_PARAMS                 ?= $(or $(PNR_PARAMS_$(PNR_TOP)),$(SLICE_PNR_PARAMS))
export VERILOG_TOP_PARAMS   = $(PNR_PARAMS)

# ----------------------------------------------------------------------------
# Macros
# ----------------------------------------------------------------------------
SHN_MACROS                  = fakeram7_256x256 fakeram7_256x32 \
                              fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
export ADDITIONAL_LEFS      = $(foreach m,$(SHN_MACROS),$(FLOW_HOME)/platforms/asap7/lef/$(m).lef)
export ADDITIONAL_LIBS      = $(foreach m,$(SHN_MACROS),$(FLOW_HOME)/platforms/asap7/lib/NLDM/$(m).lib)
export GDS_ALLOW_EMPTY      = fake.*

# ----------------------------------------------------------------------------
# Synthesis
# ----------------------------------------------------------------------------
export SYNTH_HDL_FRONTEND   = slang
export SYNTH_ARGS           = -noabc
export SYNTH_HIERARCHICAL   = 1
export ABC_CLOCK_PERIOD_IN_PS = 2500
export ADDER_MAP_FILE       =

# Every array above this size is behind a RAM wrapper that maps to macros.
export SYNTH_MEMORY_MAX_BITS = 4096

# ----------------------------------------------------------------------------
# Corners
# ----------------------------------------------------------------------------
export CORNER               = WC
export CORNERS              = WC BC
export WC_LIB_FILES         = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES         = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# ----------------------------------------------------------------------------
# Floorplan and placement
# ----------------------------------------------------------------------------
# Earlier runs at 40 % utilization and a placement density of 0.60 left
# 2,000 to 7,000 violations after each detailed router pass of the units
# over 15,000 cells, so every unit is laid out at 30 % and 0.50.
export CORE_UTILIZATION     ?= 30
export IO_PLACER_H          = M4 M6
export IO_PLACER_V          = M5 M7
export CORE_ASPECT_RATIO    = 1
export PLACE_DENSITY        ?= 0.50
export MACRO_PLACE_HALO     = 2 2

# A unit with a placement file of its own has its macros placed from it.
export MACRO_PLACEMENT_TCL  = $(wildcard $(SHN_SYN)/macros_$(PNR_TOP).tcl)
export TNS_END_PERCENT      = 100

# Hold is repaired before detailed routing to a 20 ps margin, because the
# line buffer lost 3 ps of hold slack at the fast corner between global
# routing and the extracted parasitics of the routed design.
export HOLD_SLACK_MARGIN    = 20

# ----------------------------------------------------------------------------
# Clock tree
# ----------------------------------------------------------------------------
# By default macro clock pins are grouped four to a 56 um cluster behind one
# leaf buffer, which left the line buffer's macro read clocks 148 ps apart.
# Macro clusters of 20 um and register clusters of 40 um bring its estimated
# spread after clock tree synthesis from 141 ps to 84 ps. Every unit uses
# these settings.
export CTS_ARGS             = -sink_clustering_enable -repair_clock_nets \
                              -macro_clustering_max_diameter 20 \
                              -sink_clustering_max_diameter 40
