# ============================================================================
# Makefile : ingress unit test
# ============================================================================

ROOT      := $(abspath ../../..)
BUILD     ?= $(ROOT)/build/unit/ingress
VERILATOR ?= verilator
JOBS      ?= $(shell nproc)
SEED      ?= 1

EDGE_SRCS := $(ROOT)/rtl/common/shn_fifo.v \
             $(ROOT)/rtl/common/shn_rr_arb.v \
             $(ROOT)/rtl/common/shn_link_credit.v \
             $(ROOT)/rtl/llc/shn_llc_netport.v \
             $(ROOT)/rtl/llc/shn_llc_ingress.v \
             $(ROOT)/rtl/llc/shn_llc_regs.v \
             $(ROOT)/rtl/llc/shn_llc_regs_log.v \
             $(ROOT)/rtl/llc/shn_llc_regs_maint.v \
             $(ROOT)/rtl/sva/shn_fifo_chk.sv \
             $(ROOT)/rtl/sva/shn_llc_netport_chk.sv \
             $(ROOT)/rtl/sva/shn_link_credit_chk.sv \
             $(ROOT)/rtl/sva/shn_bind_link.sv \
             $(ROOT)/rtl/sva/shn_llc_ingress_chk.sv \
             $(ROOT)/rtl/sva/shn_llc_regs_chk.sv \
             $(ROOT)/rtl/sva/shn_bind_edge.sv
VERDICT   := $(ROOT)/dv/tb/shn_tb_verdict_pkg.sv $(ROOT)/dv/tb/shn_tb_verdict.cpp
# the simulations are short, so the C++ is built without optimization
OPT       ?= OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O1
VFLAGS    := --binary --timing --assert -j $(JOBS) -MAKEFLAGS "$(OPT)" \
             -I$(ROOT)/rtl/include --top-module tb_ingress --x-assign unique --x-initial unique

# coverage data, one file per run, written only when COVERAGE names a folder
COVERAGE  ?=
ifneq ($(COVERAGE),)
VFLAGS    += --coverage-line --coverage-user
else
# Every output file is compiled on its own, so a mutant copy takes the files
# its fault leaves unchanged from the compiler cache. Verilator would join
# them into one file per build job.
VFLAGS    += --output-groups 0
endif

# full build, accelerator-only build with odd slices and 128-byte lines, and
# one slice with the widest line address
CFG_full  :=
CFG_accel := -GSLICE_ID=2 -GNUM_SLICES=3 -GLINE_BYTES=128 -GNUM_CLIENTS=5 -GPADDR_WIDTH=40 \
             -GSHARERS_EN=0 -GNUM_TRACKERS=8
CFG_wide  := -GSLICE_ID=0 -GNUM_SLICES=1 -GNUM_CLIENTS=2 -GPADDR_WIDTH=52 -GNUM_TRACKERS=64
CONFIGS   := full accel wide

.PHONY: run
run: $(foreach c,$(CONFIGS),$(BUILD)/$(c)/Vtb_ingress)
	@set -e; for c in $(CONFIGS); do echo "config $$c"; \
	  $(BUILD)/$$c/Vtb_ingress +verilator+rand+reset+2 +verilator+seed+$(SEED) \
	  $(if $(COVERAGE),+verilator+coverage+file+$(COVERAGE)/ingress_$$c.dat); done

$(BUILD)/%/Vtb_ingress: tb_ingress.sv $(EDGE_SRCS) $(VERDICT)
	mkdir -p $(BUILD)/$*
	$(VERILATOR) $(VFLAGS) $(CFG_$*) --Mdir $(BUILD)/$* -o Vtb_ingress $(EDGE_SRCS) $(VERDICT) tb_ingress.sv \
	  > $(BUILD)/$*/build.log
