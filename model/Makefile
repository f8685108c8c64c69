# ============================================================================
# Makefile : rumur runs of the protocol and tag pipeline models
# ============================================================================

# ----------------------------------------------------------------------------
# Tools and options
# ----------------------------------------------------------------------------

RUMUR      ?= rumur
CC         ?= cc
THREADS    ?= 2
BUILD      ?= ../build/model
RUMURFLAGS  = --threads $(THREADS) --pack-state off --counterexample-trace diff
CFLAGS      = -O2 -mcx16
LDLIBS      = -lpthread

# ----------------------------------------------------------------------------
# Runs
# ----------------------------------------------------------------------------

# msg_a: MESI, accelerator, GPU. msg_b: MESI, accelerator, owning accelerator.
RUNS = msg_a msg_b pipe

.PHONY: all clean $(RUNS)

all: $(RUNS)

$(BUILD):
	mkdir -p $@

$(BUILD)/msg_a.m: shn_msg.m | $(BUILD)
	cp $< $@

$(BUILD)/msg_b.m: shn_msg.m | $(BUILD)
	sed -e "s/^  KIND_2      : K_GPU;/  KIND_2      : K_OWNER;/" -e "s/^  SECOND_REQ  : 1;/  SECOND_REQ  : 0;/" $< > $@
	grep -q "^  KIND_2      : K_OWNER;" $@

$(BUILD)/pipe.m: shn_pipe.m | $(BUILD)
	cp $< $@

$(BUILD)/%.c: $(BUILD)/%.m
	$(RUMUR) $(RUMURFLAGS) --output $@ $<

$(BUILD)/%.bin: $(BUILD)/%.c
	$(CC) $(CFLAGS) -o $@ $< $(LDLIBS)

# The verifier exits non-zero on any invariant, assertion, deadlock or liveness failure.
$(RUNS): %: $(BUILD)/%.bin
	@echo "== $@"
	@/usr/bin/time -o $(BUILD)/$@.time -f "%e %U %S" $< > $(BUILD)/$@.log 2>&1; status=$$?; \
	  grep -E 'error\(s\) found|No error found|states, .* rules fired' $(BUILD)/$@.log | sort -u; \
	  tail -1 $(BUILD)/$@.time | awk '{printf "\twall %.0f s, cpu %.0f s\n", $$1, $$2 + $$3}'; \
	  if [ $$status -ne 0 ]; then echo "$@ failed, trace in $(BUILD)/$@.log"; exit 1; fi

clean:
	rm -rf $(BUILD)
