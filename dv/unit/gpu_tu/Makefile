# ============================================================================
# Makefile : GPU translation unit testbench
# ============================================================================

ROOT      := ../../..
BUILD     ?= $(ROOT)/build/tu/gpu_tu
VERILATOR ?= verilator
JOBS      ?= $(shell nproc)
SEEDS     ?= 1 2 3
LINES     ?= 64 128

RTL := $(ROOT)/rtl/common/shn_fifo.v \
       $(ROOT)/rtl/common/shn_ram_1r1w.v \
       $(ROOT)/rtl/common/shn_link_credit.v \
       $(ROOT)/rtl/tu/shn_tu_link.v \
       $(ROOT)/rtl/tu/shn_tu_payload.v \
       $(ROOT)/rtl/tu/shn_mesi_tu_req.v \
       $(ROOT)/rtl/tu/shn_gpu_tu_req.v \
       $(ROOT)/rtl/tu/shn_gpu_tu.v \
       $(ROOT)/rtl/tu/shn_mesi_tu_fwd.v \
       $(ROOT)/rtl/tu/shn_mesi_tu.v \
       $(ROOT)/rtl/sva/shn_mesi_tu_chk.sv \
       $(ROOT)/rtl/sva/shn_gpu_tu_chk.sv \
       $(ROOT)/rtl/sva/shn_link_credit_chk.sv \
       $(ROOT)/rtl/sva/shn_bind_link.sv \
       $(ROOT)/rtl/sva/shn_bind_tu.sv
VERDICT := $(ROOT)/dv/tb/shn_tb_verdict_pkg.sv $(ROOT)/dv/tb/shn_tb_verdict.cpp

# the simulations are short, so the C++ is built without optimization
OPT       ?= OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O1
VFLAGS := --binary --timing --assert -MAKEFLAGS "$(OPT)" -Wno-fatal -Wno-lint -Wno-style \
          -I$(ROOT)/rtl/include --top-module tb_gpu_tu -j $(JOBS) --x-assign unique --x-initial unique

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

.PHONY: run clean

# one build per line size, and the seeds as plusargs
run:
	@mkdir -p $(BUILD)
	@set -e; for l in $(LINES); do \
	  dir=$(BUILD)/l$$l; \
	  $(VERILATOR) $(VFLAGS) -GLINE_BYTES=$$l --Mdir $$dir \
	    $(RTL) $(VERDICT) tb_gpu_tu.sv -o sim >$$dir.build.log 2>&1 \
	    || { echo "FAIL build LINE_BYTES=$$l (see $$dir.build.log)"; exit 1; }; \
	  for s in $(SEEDS); do \
	    $$dir/sim +seed=$$s +shn_ram_random +verilator+rand+reset+2 +verilator+seed+$$s $(if $(COVERAGE),+verilator+coverage+file+$(COVERAGE)/gpu_tu_l$${l}_s$${s}.dat) \
	      | tee $${dir}_s$$s.log; \
	    grep -q '^PASS' $${dir}_s$$s.log || exit 1; \
	  done; \
	done

clean:
	rm -rf $(BUILD)
