# ============================================================================
# Makefile : top-level testbench builds and test runs
# ============================================================================

REPO      := $(abspath ..)
BUILD     ?= $(REPO)/build/dv
VERILATOR ?= verilator
JOBS      ?= $(shell nproc)
TEST      ?=
SEED      ?=
COVERAGE  ?=

# ----------------------------------------------------------------------------
# Builds, each with its file list, checkers and top-level parameters
# ----------------------------------------------------------------------------
BUILDS := main acc big slices16 trackers64 acc_alt clients6

SVA_CORE := rtl/sva/shn_fifo_chk.sv rtl/sva/shn_llc_netport_chk.sv rtl/sva/shn_link_credit_chk.sv \
            rtl/sva/shn_bind_link.sv rtl/sva/shn_llc_ingress_chk.sv \
            rtl/sva/shn_llc_regs_chk.sv rtl/sva/shn_llc_core_chk.sv rtl/sva/shn_llc_data_chk.sv \
            rtl/sva/shn_llc_miss_chk.sv rtl/sva/shn_llc_maint_chk.sv rtl/sva/shn_bind_core.sv \
            rtl/sva/shn_bind_edge.sv rtl/sva/shn_bind_maint.sv rtl/sva/shn_llc_tp_ram_chk.sv \
            rtl/sva/shn_llc_shr_chk.sv rtl/sva/shn_llc_lbuf_chk.sv rtl/sva/shn_fifo_ram_chk.sv
# concurrent forms of the proved properties, with their binds
SVA_CORE += rtl/sva/shn_fifo_formal_chk.sv rtl/sva/shn_fifo_ram_formal_chk.sv rtl/sva/shn_rr_arb_formal_chk.sv \
            rtl/sva/shn_llc_netport_formal_chk.sv rtl/sva/shn_llc_link_rx_chk.sv \
            rtl/sva/shn_llc_trk_age_formal_chk.sv rtl/sva/shn_llc_trk_iss_chk.sv \
            rtl/sva/shn_llc_trk_hold_chk.sv rtl/sva/shn_llc_tp_formal_chk.sv \
            rtl/sva/shn_llc_vbuf_formal_chk.sv rtl/sva/shn_llc_owner_formal_chk.sv \
            rtl/sva/shn_llc_shr_formal_chk.sv rtl/sva/shn_llc_tp_dec_chk.sv
SVA_TU   := rtl/sva/shn_mesi_tu_chk.sv rtl/sva/shn_gpu_tu_chk.sv rtl/sva/shn_bind_tu.sv

FLIST_main := rtl/shn_llc_full.f
SVA_main   := $(SVA_CORE) $(SVA_TU)
PARAM_main := -GNUM_SLICES=2 -GNUM_SETS=64 -GNUM_WAYS=16 -GLINE_BYTES=64 -GNUM_CLIENTS=8 \
              -GNUM_TRACKERS=48 -GSHARERS_EN=1 -GNUM_MESI=2 -GNUM_GPU=2

# The accelerator-only file list has no shn_mesi_tu, so its checker and the
# translation-unit binds stay out. The build has no GPU client either, and it
# keeps the LINE_OWNERS default of shn_llc, as the shipped build does.
FLIST_acc  := rtl/shn_llc_accel.f
SVA_acc    := $(SVA_CORE)
PARAM_acc  := -GNUM_SLICES=1 -GNUM_SETS=16 -GNUM_WAYS=4 -GLINE_BYTES=128 -GNUM_CLIENTS=2 \
              -GNUM_TRACKERS=64 -GSHARERS_EN=0 -GNUM_MESI=0 -GNUM_GPU=0 -DSHN_TB_NO_MESI \
              -DSHN_TB_SHIPPED_LINE_OWNERS

# The last two accelerators of the wide build are line-granular owners.
FLIST_big  := rtl/shn_llc_full.f
SVA_big    := $(SVA_CORE) $(SVA_TU)
PARAM_big  := -GNUM_SLICES=3 -GNUM_SETS=16 -GNUM_WAYS=4 -GLINE_BYTES=128 -GNUM_CLIENTS=32 \
              -GNUM_TRACKERS=8 -GSHARERS_EN=1 -GNUM_MESI=4 -GNUM_GPU=4 -GLINE_ACCS=2

# parameter corners: sixteen slices, and one full slice with 64 trackers
FLIST_slices16 := rtl/shn_llc_full.f
SVA_slices16   := $(SVA_CORE) $(SVA_TU)
PARAM_slices16 := -GNUM_SLICES=16 -GNUM_SETS=16 -GNUM_WAYS=4 -GLINE_BYTES=128 -GNUM_CLIENTS=32 \
                  -GNUM_TRACKERS=8 -GSHARERS_EN=1 -GNUM_MESI=4 -GNUM_GPU=4

FLIST_trackers64 := rtl/shn_llc_full.f
SVA_trackers64   := $(SVA_CORE) $(SVA_TU)
PARAM_trackers64 := -GNUM_SLICES=1 -GNUM_SETS=16 -GNUM_WAYS=16 -GLINE_BYTES=64 -GNUM_CLIENTS=8 \
                    -GNUM_TRACKERS=64 -GSHARERS_EN=1 -GNUM_MESI=2 -GNUM_GPU=2

# six clients, so client IDs 6 and 7 fit the ID field and name no client
FLIST_clients6 := rtl/shn_llc_full.f
SVA_clients6   := $(SVA_CORE) $(SVA_TU)
PARAM_clients6 := -GNUM_SLICES=3 -GNUM_SETS=16 -GNUM_WAYS=8 -GLINE_BYTES=64 -GNUM_CLIENTS=6 \
                  -GNUM_TRACKERS=12 -GSHARERS_EN=1 -GNUM_MESI=2 -GNUM_GPU=2

# accelerator-only build with rolled loops and no DFG pass
FLIST_acc_alt := $(FLIST_acc)
SVA_acc_alt   := $(SVA_acc)
PARAM_acc_alt := $(PARAM_acc)
VGEN_acc_alt  := --unroll-count 4 -fno-dfg

# C++ optimization of the models. The runs take seconds and the compiles take
# minutes, so the models are built at -O0. The main build, which has most of
# the runs, keeps -O1 on its fast path.
OPT      ?= OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O1
OPT_main ?= OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1

TB_SRCS := dv/tb/shn_tb_verdict_pkg.sv dv/tb/shn_tb_pkg.sv dv/tb/shn_tb_commit_mon.sv dv/tb/shn_tb_ram_door.sv \
           dv/tb/shn_tb_ram_fill.sv dv/tb/shn_tb_net.sv dv/tb/shn_tb_axi_mem.sv dv/tb/shn_tb_apb.sv \
           dv/tb/shn_tb_acc.sv dv/tb/shn_tb_mesi.sv dv/tb/shn_tb_gpu.sv dv/tb/shn_tb_top.sv
TB_CPP  := $(REPO)/dv/tb/shn_tb_verdict.cpp
TB_DEPS := $(addprefix $(REPO)/,$(TB_SRCS)) $(TB_CPP) $(wildcard $(REPO)/dv/tb/*.svh) $(wildcard $(REPO)/dv/tests/*.svh) $(wildcard $(REPO)/rtl/include/*.vh)

# Loop unrolling and the DFG pass stay at Verilator's defaults, apart from
# acc_alt, which changes the order in which processes of one time step run.
# Every build takes the random-reset switches, so acc_alt still differs from
# acc in its code generation alone.
VFLAGS := --binary --timing --assert -Wall -Wno-fatal --top-module shn_tb_top \
          -Irtl/include -Idv/tests -Idv/tb dv/tb/shn_tb_waivers.vlt \
          --output-split 20000 --output-split-cfuncs 2000

# Unset variables and X assignments take values drawn at run time, which
# run.sh seeds per list line.
VFLAGS += --x-assign unique --x-initial unique

# COVERAGE names a folder for one data file per list line. The builds then
# take the line and user coverage switches and the cover points.
COV_POINTS := dv/coverage/shn_cov_points.sv
ifneq ($(COVERAGE),)
VFLAGS  += --coverage-line --coverage-user $(COV_POINTS)
TB_DEPS += $(REPO)/$(COV_POINTS)
endif

# ----------------------------------------------------------------------------
# Targets
# ----------------------------------------------------------------------------
# Every list line is a target that depends on its build. For the whole list
# the builds are made one after another, so the runs of a finished build
# share the jobs with the compile of the next.
LIST   := $(REPO)/dv/tests/tests.list
RUNSH  := BUILD=$(BUILD) ONLY=$(TEST) SEED=$(SEED) COVERAGE=$(COVERAGE) bash $(REPO)/dv/tests/run.sh
LINES   = $(shell $(RUNSH) select $(LIST) | awk '{print "line." $$1 "." $$2}')
SPLIT   = $(subst ., ,$*)

.PHONY: all build test run lines sum lint clean
.SECONDEXPANSION:

all: test

build: $(foreach b,$(BUILDS),$(BUILD)/$(b)/Vshn_tb_top)

# a build depends on every RTL and checker file it reads
RTL_DEPS = $(REPO)/$(1) $(addprefix $(REPO)/,$(shell grep -v '^+' $(REPO)/$(1)) $(2))

$(BUILD)/%/Vshn_tb_top: $(TB_DEPS) $$(call RTL_DEPS,$$(FLIST_$$*),$$(SVA_$$*))
	@mkdir -p $(BUILD)/$*
	@echo "build $*"
	@cd $(REPO) && /usr/bin/time -o $(BUILD)/$*/build.time -f "%e %U %S" \
	  $(VERILATOR) $(VFLAGS) $(VGEN_$*) -MAKEFLAGS "$(or $(OPT_$*),$(OPT))" $(PARAM_$*) -f $(FLIST_$*) $(SVA_$*) $(TB_SRCS) $(TB_CPP) \
	  -Mdir $(BUILD)/$* -j $(JOBS) > $(BUILD)/$*/build.log 2>&1 \
	  || (tail -40 $(BUILD)/$*/build.log; exit 1)

ifeq ($(TEST),)
CHAIN_FROM := $(wordlist 2,$(words $(BUILDS)),x $(BUILDS))
CHAIN_TO   := $(wordlist 2,$(words $(BUILDS)),$(BUILDS))
$(foreach n,$(shell seq $(words $(CHAIN_TO))),\
  $(eval $(BUILD)/$(word $(n),$(CHAIN_TO))/Vshn_tb_top: | $(BUILD)/$(word $(n),$(CHAIN_FROM))/Vshn_tb_top))
lines: $(BUILD)/$(lastword $(BUILDS))/Vshn_tb_top
endif

lines: $$(LINES)

line.%: $(BUILD)/$$(word 2,$$(SPLIT))/Vshn_tb_top
	@$(RUNSH) one $(word 1,$(SPLIT)) $(LIST)

# every line of the list, or of one test with TEST=name, optionally with
# another seed: make run TEST=test_random SEED=7
test run:
	@$(MAKE) --no-print-directory -k -j $(JOBS) lines LIST=$(LIST); $(RUNSH) sum $(LIST)

sum:
	@$(RUNSH) sum $(LIST)

lint:
	cd $(REPO) && $(VERILATOR) --lint-only --timing -Wall --top-module shn_tb_top -Irtl/include -Idv/tests -Idv/tb \
	  dv/tb/shn_tb_waivers.vlt $(PARAM_main) -f $(FLIST_main) $(SVA_main) $(TB_SRCS)

clean:
	rm -rf $(BUILD)
