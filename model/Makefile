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
# msg_clean and msg_inval: the msg_a mix with a maintenance agent, no second
# request behind ReqS and no eviction. pipe: tag pipeline with line operations.
# pipe_replay_looks: a clean's replay after its revocation looks up holds, as
# the RTL does, and relies on the hold-lookup rule alone.
RUNS     = msg_a msg_b msg_clean msg_inval pipe pipe_replay_looks

# Variants that must fail: a clean's replay that looks up holds without the
# hold-lookup rule, a clean whose line hold turns into a parked hold when its
# writeback pass parks, a lookup that counts the park hold of a tracker
# waiting for the looker, and a whole-line revocation that holds only the
# named words.
VARIANTS = pipe_replay_waits pipe_park_release msg_park_release pipe_look_all pipe_line_words \
           msg_line_words

MIX_B    = -e "s/^  KIND_2      : K_GPU;/  KIND_2      : K_OWNER;/"
NO_2ND   = -e "s/^  SECOND_REQ  : 1;/  SECOND_REQ  : 0;/"
NO_EVICT = -e "s/^  EVICT       : 1;/  EVICT       : 0;/"
CLEAN    = -e "s/^  MAINT       : 0;/  MAINT       : 1;/"
INVAL    = -e "s/^  MAINT       : 0;/  MAINT       : 2;/"
LOOK_ALL = -e "s/^  LOOK_SKIP    : 1;/  LOOK_SKIP    : 0;/"
WORDS    = -e "s/^  LINE_TAKE    : 1;/  LINE_TAKE    : 0;/"

.PHONY: all variants clean $(RUNS) $(VARIANTS)

all: $(RUNS)

$(BUILD):
	mkdir -p $@

$(BUILD)/msg_a.m: shn_msg.m | $(BUILD)
	cp $< $@

$(BUILD)/msg_b.m: shn_msg.m | $(BUILD)
	sed $(MIX_B) $(NO_2ND) $< > $@
	grep -q "^  KIND_2      : K_OWNER;" $@

$(BUILD)/msg_clean.m: shn_msg.m | $(BUILD)
	sed $(CLEAN) $(NO_2ND) $(NO_EVICT) $< > $@
	grep -q "^  MAINT       : 1;" $@

$(BUILD)/msg_inval.m: shn_msg.m | $(BUILD)
	sed $(INVAL) $(NO_2ND) $(NO_EVICT) $< > $@
	grep -q "^  MAINT       : 2;" $@

$(BUILD)/msg_park_release.m: shn_msg.m | $(BUILD)
	sed $(CLEAN) $(NO_2ND) $(NO_EVICT) -e "s/^  PARK_RELEASE : 0;/  PARK_RELEASE : 1;/" $< > $@
	grep -q "^  PARK_RELEASE : 1;" $@

$(BUILD)/msg_line_words.m: shn_msg.m | $(BUILD)
	sed $(WORDS) $< > $@
	grep -q "^  LINE_TAKE    : 0;" $@

$(BUILD)/pipe.m: shn_pipe.m | $(BUILD)
	cp $< $@

$(BUILD)/pipe_replay_looks.m: shn_pipe.m | $(BUILD)
	sed -e "s/^  REPLAY_WAITS : 0;/  REPLAY_WAITS : 1;/" $< > $@
	grep -q "^  REPLAY_WAITS : 1;" $@

$(BUILD)/pipe_replay_waits.m: shn_pipe.m | $(BUILD)
	sed -e "s/^  REPLAY_WAITS : 0;/  REPLAY_WAITS : 1;/" $(LOOK_ALL) $< > $@
	grep -q "^  REPLAY_WAITS : 1;" $@
	grep -q "^  LOOK_SKIP    : 0;" $@

$(BUILD)/pipe_look_all.m: shn_pipe.m | $(BUILD)
	sed $(LOOK_ALL) $< > $@
	grep -q "^  LOOK_SKIP    : 0;" $@

$(BUILD)/pipe_line_words.m: shn_pipe.m | $(BUILD)
	sed $(WORDS) $< > $@
	grep -q "^  LINE_TAKE    : 0;" $@

$(BUILD)/pipe_park_release.m: shn_pipe.m | $(BUILD)
	sed -e "s/^  PARK_RELEASE : 0;/  PARK_RELEASE : 1;/" $< > $@
	grep -q "^  PARK_RELEASE : 1;" $@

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

# A variant passes only when its verifier reports an error.
$(VARIANTS): %: $(BUILD)/%.bin
	@echo "== $@"
	@/usr/bin/time -o $(BUILD)/$@.time -f "%e %U %S" $< > $(BUILD)/$@.log 2>&1; status=$$?; \
	  grep -E -A2 'error trace for the error' $(BUILD)/$@.log | tail -1; \
	  grep -E 'error\(s\) found|No error found|states, .* rules fired' $(BUILD)/$@.log | sort -u; \
	  tail -1 $(BUILD)/$@.time | awk '{printf "\twall %.0f s, cpu %.0f s\n", $$1, $$2 + $$3}'; \
	  if [ $$status -eq 0 ]; then echo "$@ found no error"; exit 1; fi

variants: $(VARIANTS)

clean:
	rm -rf $(BUILD)
