# ============================================================================
# Makefile : SymbiYosys proofs at small sizes
# ============================================================================

BUILD    ?= $(abspath ../build/formal)
SBY      ?= sby
SBY_JOBS ?= 2

PROOFS := shn_fifo shn_fifo_ram shn_rr_arb shn_llc_trk_age shn_llc_trk_iss shn_llc_trk_hold shn_llc_tp shn_llc_tp_dec shn_llc_netport shn_llc_link_rx shn_llc_vbuf shn_llc_owner shn_llc_shr

.PHONY: all clean $(PROOFS)

all: $(PROOFS)

# Each .sby sets a timeout, and sby exits non-zero on FAIL, ERROR and
# UNKNOWN, so an undecided proof fails the run.
$(PROOFS):
	mkdir -p $(BUILD)
	$(SBY) -f -j $(SBY_JOBS) --prefix $(BUILD)/$@ $@.sby

clean:
	rm -rf $(BUILD)
