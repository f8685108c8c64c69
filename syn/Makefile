# ============================================================================
# Makefile : full-size synthesis, slice layout and netlist check
# ============================================================================

SHELL      := /bin/bash
ROOT       := $(abspath $(CURDIR)/..)
BUILD      ?= $(ROOT)/build/syn
SRC        := $(BUILD)/src
NUM_CORES  ?= $(shell nproc)
$(if $(FLOW_HOME),,$(error FLOW_HOME must name the OpenROAD flow directory))
PLATFORM   := $(FLOW_HOME)/platforms/asap7

export FLOW_HOME
export TMPDIR := /tmp

# Full build, one slice of which is synthesized (the eight slices are one
# module, told their number by a port). The netlist check uses the real top level with one
# reduced slice, so that synthesis and simulation take minutes. The full
# build is taken with eight MESI clients (LINE_OWNERS 255), so that the
# line-granular owner logic is kept.
FULL_PARAMS  := NUM_SETS 512 NUM_WAYS 16 LINE_BYTES 64 NUM_CLIENTS 32 \
                NUM_TRACKERS 48 PADDR_WIDTH 48 SHARERS_EN 1 LINE_OWNERS 255
SLICE_PARAMS := NUM_SLICES 8 $(FULL_PARAMS)
REGS_PARAMS  := NUM_SLICES 8 $(FULL_PARAMS)
GLS_PARAMS   := NUM_SLICES 1 NUM_SETS 64 NUM_WAYS 4 LINE_BYTES 64 NUM_CLIENTS 4 \
                NUM_TRACKERS 8 PADDR_WIDTH 48 SHARERS_EN 1 LINE_OWNERS 1

# Translation units, one instance per MESI or GPU client, each its own top
# with the unit defaults of the full build
TU_UNITS     := shn_mesi_tu shn_gpu_tu
TU_PARAMS    := NUM_SLICES 8 LINE_BYTES 64 PADDR_WIDTH 48

# Slice units, largest first so that two jobs finish close together
SLICE_UNITS  := shn_llc_trk shn_llc_data shn_llc_miss shn_llc_tp shn_llc_resp \
                shn_llc_owner shn_llc_netport shn_llc_shr shn_llc_lbuf shn_llc_ingress \
                shn_llc_maint
SYNTH_JOBS   ?= 2

# A 64 KiB slice is far past what routes in an hour, so make pnr lays out
# its units one by one, each from config.mk and constraints.sdc, and then
# the translation units. The data unit's size does not follow the slice
# parameters, so its bank and merge sub-units are laid out in its place.
PNR_TOPS     ?= shn_llc_trk shn_llc_data_bank shn_llc_merge shn_llc_miss shn_llc_tp shn_llc_resp \
                shn_llc_owner shn_llc_netport shn_llc_shr shn_llc_lbuf shn_llc_ingress \
                shn_llc_maint shn_llc_regs $(TU_UNITS)
PNR_TARGET   ?= finish

FLIST        := rtl/shn_llc_full.f
CELL_MODELS  := $(wildcard $(PLATFORM)/verilog/stdcell/*RVT*.v) $(PLATFORM)/verilog/stdcell/empty.v
MACRO_MODELS := $(wildcard $(CURDIR)/models/*.v)
TILERS       := $(SRC)/rtl/common/shn_ram_1rw_asap7.v $(SRC)/rtl/common/shn_ram_1r1w_asap7.v

.PHONY: synth pnr gls tilers snapshot

# ----------------------------------------------------------------------------
# Source snapshot
# ----------------------------------------------------------------------------
# Every target builds from a copy of rtl/, so edits made during a long run
# do not reach it halfway.
snapshot:
	rm -rf $(SRC)
	mkdir -p $(SRC)/syn
	cp -r $(ROOT)/rtl $(SRC)/
	cp $(CURDIR)/config.mk $(CURDIR)/constraints.sdc $(CURDIR)/pnr_check.tcl \
	  $(CURDIR)/input_reference.tcl $(CURDIR)/macros_*.tcl $(SRC)/syn/

# ----------------------------------------------------------------------------
# make synth
# ----------------------------------------------------------------------------
# The slice is elaborated once and split into its units, each unit and the
# slice glue are mapped in their own Yosys run, and the unit netlists are
# joined under shn_llc_slice, so OpenSTA times paths between units. The
# register block and the top level are mapped alone, and the full build is
# timed with eight copies of the slice's boundary timing model. Each
# translation unit is mapped and timed alone.
define yosys_run
	mkdir -p $(BUILD)/$(1)
	SYN_STEP=$(6) SYN_FAST=$(5) SYN_TOP=$(2) SYN_PARAMS="$(3)" SYN_BLACKBOX="$(4)" \
	  SYN_FLIST=$(SRC)/$(FLIST) SYN_SRC=$(SRC) SYN_OUT=$(BUILD)/$(1) \
	  SYN_RTLIL=$(BUILD)/split/design.il \
	  /usr/bin/time -f "%e s %M kB" -o $(BUILD)/$(1)/usage.txt \
	  yosys -q -l $(BUILD)/$(1)/yosys.log -c $(CURDIR)/synth.tcl > /dev/null
endef

define sta_run
	STA_NETLIST="$(3)" STA_TOP=$(2) STA_OUT=$(BUILD)/$(1) STA_LIBS="$(4)" STA_MODEL="$(5)" \
	  /usr/bin/time -f "%e s %M kB" -o $(BUILD)/$(1)/usage.txt \
	  sta -no_init -no_splash -exit $(CURDIR)/sta.tcl > $(BUILD)/$(1)/sta.log
	test -s $(BUILD)/$(1)/summary.txt
endef

UNIT_NETLISTS := $(foreach unit,$(SLICE_UNITS),$(BUILD)/unit/$(unit)/netlist.v)
SLICE_NETLIST := $(BUILD)/unit/shn_llc_slice/netlist.v $(UNIT_NETLISTS)

TU_SUMMARIES  := $(foreach unit,$(TU_UNITS),$(BUILD)/tu/$(unit)/sta/summary.txt)

synth: snapshot
	rm -rf $(BUILD)/split $(BUILD)/unit $(BUILD)/slice $(BUILD)/regs $(BUILD)/top $(BUILD)/llc \
	  $(BUILD)/tu
	$(MAKE) -j$(SYNTH_JOBS) $(BUILD)/slice/summary.txt $(BUILD)/llc/summary.txt $(TU_SUMMARIES)
	set -o pipefail; python3 $(CURDIR)/report.py $(BUILD) $(SLICE_UNITS) --tu $(TU_UNITS) \
	  | tee $(BUILD)/report.txt

$(BUILD)/split/design.il:
	$(call yosys_run,split,shn_llc_slice,$(SLICE_PARAMS),,,split)
	test "$$(sort $(BUILD)/split/units.txt)" = "$$(printf '%s\n' $(SLICE_UNITS) | sort)"

$(BUILD)/unit/shn_llc_slice/netlist.v: $(BUILD)/split/design.il
	$(call yosys_run,unit/shn_llc_slice,shn_llc_slice,,$(SLICE_UNITS),,map)

$(BUILD)/unit/%/netlist.v: $(BUILD)/split/design.il
	$(call yosys_run,unit/$*,$*,,,,map)

$(BUILD)/regs/netlist.v:
	$(call yosys_run,regs,shn_llc_regs,$(REGS_PARAMS),,,full)

$(BUILD)/top/netlist.v:
	$(call yosys_run,top,shn_llc,NUM_SLICES 8 $(FULL_PARAMS),shn_llc_slice shn_llc_regs,,full)

$(BUILD)/slice/summary.txt: $(SLICE_NETLIST)
	mkdir -p $(BUILD)/slice
	$(call sta_run,slice,shn_llc_slice,$(SLICE_NETLIST),,$(BUILD)/slice/shn_llc_slice.lib)
	test -s $(BUILD)/slice/shn_llc_slice.lib

$(BUILD)/llc/summary.txt: $(BUILD)/top/netlist.v $(BUILD)/regs/netlist.v $(BUILD)/slice/summary.txt
	mkdir -p $(BUILD)/llc
	$(call sta_run,llc,shn_llc,$(BUILD)/top/netlist.v $(BUILD)/regs/netlist.v,$(BUILD)/slice/shn_llc_slice.lib)

$(BUILD)/tu/%/netlist.v:
	$(call yosys_run,tu/$*,$*,$(TU_PARAMS),,,full)

.PRECIOUS: $(BUILD)/tu/%/netlist.v

$(BUILD)/tu/%/sta/summary.txt: $(BUILD)/tu/%/netlist.v
	mkdir -p $(BUILD)/tu/$*/sta
	$(call sta_run,tu/$*/sta,$*,$(BUILD)/tu/$*/netlist.v)

# ----------------------------------------------------------------------------
# make pnr
# ----------------------------------------------------------------------------
FLOW_ARGS = -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(SRC)/syn/config.mk SHN_SRC=$(SRC) \
            PNR_TOP=$(1) WORK_HOME=$(BUILD)/$(1) NUM_CORES=$(NUM_CORES)

pnr: snapshot
	for top in $(PNR_TOPS); do \
	  echo "layout of $$top"; \
	  mkdir -p $(BUILD)/$$top; \
	  /usr/bin/time -f "%e s %M kB" -o $(BUILD)/$$top/usage.txt \
	    $(MAKE) $(call FLOW_ARGS,$$top) $(PNR_TARGET) > $(BUILD)/$$top.log 2>&1 \
	    || tail -20 $(BUILD)/$$top.log; \
	  $(MAKE) $(call FLOW_ARGS,$$top) run RUN_SCRIPT=$(SRC)/syn/pnr_check.tcl \
	    RUN_LOG_NAME_STEM=signoff > /dev/null 2>&1 || true; \
	done
	set -o pipefail; python3 $(CURDIR)/report.py --pnr $(BUILD) $(PNR_TOPS) | tee $(BUILD)/report.txt

# ----------------------------------------------------------------------------
# make gls
# ----------------------------------------------------------------------------
# The macro tilers are first checked against a flop reference in every
# shape the slice uses. The bench is then run on the RTL, and the reduced
# top-level netlist and the netlists of both translation units are
# simulated with it from unknown state: a reset check followed by an
# exchange between an accelerator, a MESI L1 behind its unit and a GPU L1
# behind its unit. The client IDs are those of the bench.
TILER_CASES := 4096:288:1:0 512:288:1:0 512:864:1:1 64:912:1:1 48:256:32:1 512:15:1:1 64:512:1:1 16:320:1:1 \
               8:558:1:1 8:1094:1:1 8:1024:4:1 8:576:1:1 8:1152:1:1

tilers: snapshot
	mkdir -p $(BUILD)/tilers
	set -e; for case in $(TILER_CASES); do \
	  IFS=: read depth width mask two <<< "$$case"; \
	  iverilog -g2005 -o $(BUILD)/tilers/tb.vvp -P shn_ram_asap7_tb.DEPTH=$$depth \
	    -P shn_ram_asap7_tb.WIDTH=$$width -P shn_ram_asap7_tb.WMASK_W=$$mask \
	    -P shn_ram_asap7_tb.TWO_PORT=$$two $(CURDIR)/tb/shn_ram_asap7_tb.v $(TILERS) $(MACRO_MODELS); \
	  vvp -n $(BUILD)/tilers/tb.vvp | tee $(BUILD)/tilers/$$depth.$$width.log | grep -q '^PASS' \
	    || { cat $(BUILD)/tilers/$$depth.$$width.log; exit 1; }; \
	  grep '^PASS' $(BUILD)/tilers/$$depth.$$width.log; \
	done

GLS_RTL      = $(addprefix $(SRC)/,$(shell sed -n 's/^\(rtl\/\(common\|llc\|tu\)\/.*\.v\|rtl\/shn_llc\.v\)$$/\1/p' \
                 $(ROOT)/$(FLIST)))
GLS_TU_PARAMS := NUM_SLICES 1 LINE_BYTES 64 PADDR_WIDTH 48
GLS_NETLISTS := $(BUILD)/gls/netlist.v $(foreach unit,$(TU_UNITS),$(BUILD)/gls/$(unit)/netlist.v)

gls: tilers
	rm -rf $(BUILD)/gls
	mkdir -p $(BUILD)/gls
	iverilog -g2005 -DSHN_GLS_RTL -o $(BUILD)/gls/rtl.vvp -I $(SRC)/rtl/include \
	  -P shn_llc_gls_tb.NUM_SETS=64 $(CURDIR)/tb/shn_llc_gls_tb.v $(GLS_RTL) 2> $(BUILD)/gls/iverilog_rtl.log
	vvp -n $(BUILD)/gls/rtl.vvp | tee $(BUILD)/gls/rtl.log | grep -v '^warning'
	grep -q '^PASS' $(BUILD)/gls/rtl.log
	$(MAKE) -j$(SYNTH_JOBS) $(GLS_NETLISTS)
	iverilog -g2005 -o $(BUILD)/gls/gls.vvp -I $(SRC)/rtl/include -P shn_llc_gls_tb.NUM_SETS=64 \
	  $(CURDIR)/tb/shn_llc_gls_tb.v $(GLS_NETLISTS) $(MACRO_MODELS) $(CELL_MODELS) \
	  2> $(BUILD)/gls/iverilog.log
	vvp -n $(BUILD)/gls/gls.vvp | tee $(BUILD)/gls/sim.log | grep -v '^warning'
	grep -q '^PASS' $(BUILD)/gls/sim.log

$(BUILD)/gls/netlist.v:
	$(call yosys_run,gls,shn_llc,$(GLS_PARAMS),,1,full)

$(BUILD)/gls/shn_mesi_tu/netlist.v:
	$(call yosys_run,gls/shn_mesi_tu,shn_mesi_tu,CLIENT_ID 0 $(GLS_TU_PARAMS),,1,full)

$(BUILD)/gls/shn_gpu_tu/netlist.v:
	$(call yosys_run,gls/shn_gpu_tu,shn_gpu_tu,CLIENT_ID 1 $(GLS_TU_PARAMS),,1,full)
