RUMUR ?= rumur
CC ?= cc
CFLAGS ?= -std=c11 -O2 -mcx16
LDLIBS ?= -lpthread
THREADS ?= 2
SET_BYTES ?= 1073741824
BUILD ?= $(abspath $(CURDIR)/../build/model)

MODELS := coh_messages mem_pipeline fwd_link

# Copies with one constant changed. Each must fail with the message given.
VARIANTS := coh_messages_split mem_pipeline_dr04 mem_pipeline_dr05 mem_pipeline_dr07 \
            mem_pipeline_fill_hold mem_pipeline_fill_after_hit mem_pipeline_recheck \
            mem_pipeline_head_at_pick mem_pipeline_d_ready mem_pipeline_witness_dr04 \
            mem_pipeline_witness_dr05 mem_pipeline_witness_dr07

coh_messages_split_EDIT := s/SHARED_REQ_QUEUE: true;/SHARED_REQ_QUEUE: false;/
coh_messages_split_EXPECT := memory is current when the unit owns nothing
mem_pipeline_dr04_EDIT := s/FIX_DR04: true;/FIX_DR04: false;/
mem_pipeline_dr04_EXPECT := no longer its line's\|completes on a slot without its line
mem_pipeline_dr05_EDIT := s/FIX_DR05: true;/FIX_DR05: false;/
mem_pipeline_dr05_EXPECT := every op-table entry is on its tracker's list
mem_pipeline_dr07_EDIT := s/FIX_DR07: true;/FIX_DR07: false;/
mem_pipeline_dr07_EXPECT := deadlock
mem_pipeline_fill_hold_EDIT := s/FILL_HOLDS_LINE: true;/FILL_HOLDS_LINE: false;/
mem_pipeline_fill_hold_EXPECT := operation reads a line before its fill
mem_pipeline_fill_after_hit_EDIT := s/FILL_AFTER_HIT: true;/FILL_AFTER_HIT: false;/
mem_pipeline_fill_after_hit_EXPECT := operation executes ahead of an older one of its line
mem_pipeline_recheck_EDIT := s/RECHECK_AT_I: true;/RECHECK_AT_I: false;/
mem_pipeline_recheck_EXPECT := replay of a freed op-table entry
mem_pipeline_head_at_pick_EDIT := s/HEAD_AT_I: true;/HEAD_AT_I: false;/
mem_pipeline_head_at_pick_EXPECT := replay of a freed op-table entry
mem_pipeline_d_ready_EDIT := s/D_READY_REGISTERED: true;/D_READY_REGISTERED: false;/
mem_pipeline_d_ready_EXPECT := D queue overflow
mem_pipeline_witness_dr04_EDIT := s/WITNESS: 0;/WITNESS: 4;/
mem_pipeline_witness_dr04_EXPECT := witness case reached
mem_pipeline_witness_dr05_EDIT := s/WITNESS: 0;/WITNESS: 5;/
mem_pipeline_witness_dr05_EXPECT := witness case reached
mem_pipeline_witness_dr07_EDIT := s/WITNESS: 0;/WITNESS: 7;/
mem_pipeline_witness_dr07_EXPECT := witness case reached

FWD_VARIANTS := fwd_link_spec_levels fwd_link_plan_levels fwd_link_plan_short \
                fwd_link_requester_hold fwd_link_home_hold fwd_link_flush fwd_link_expire \
                fwd_link_one_level fwd_link_answer_state fwd_link_early_wake fwd_link_fifo_depth
VARIANTS += $(FWD_VARIANTS)

NO_HOLD := s/REQUESTER_HOLDS_ALIVE: true;/REQUESTER_HOLDS_ALIVE: false;/; \
  s/HOME_HOLDS_ALIVE: true;/HOME_HOLDS_ALIVE: false;/
PLAN_LEVELS := s/SPEC_LINK_RULES: true;/SPEC_LINK_RULES: false;/

fwd_link_spec_levels_EDIT := $(NO_HOLD)
fwd_link_spec_levels_EXPECT := no lock or node of a dead life\|answer to a free forward-table entry
fwd_link_plan_levels_EDIT := $(PLAN_LEVELS)
fwd_link_plan_levels_EXPECT := link settles and drains
fwd_link_plan_short_EDIT := $(PLAN_LEVELS); $(NO_HOLD)
fwd_link_plan_short_EXPECT := no lock or node of a dead life\|answer to a free forward-table entry
fwd_link_requester_hold_EDIT := s/REQUESTER_HOLDS_ALIVE: true;/REQUESTER_HOLDS_ALIVE: false;/
fwd_link_requester_hold_EXPECT := answer to a free forward-table entry\|no lock or node of a dead life\|peer wake
fwd_link_home_hold_EDIT := s/HOME_HOLDS_ALIVE: true;/HOME_HOLDS_ALIVE: false;/
fwd_link_home_hold_EXPECT := no lock or node of a dead life\|answer to a free forward-table entry
fwd_link_flush_EDIT := s/HOME_FLUSHES: true;/HOME_FLUSHES: false;/
fwd_link_flush_EXPECT := no lock or node of a dead life
fwd_link_expire_EDIT := s/EXPIRE_AT_FLAG: true;/EXPIRE_AT_FLAG: false;/
fwd_link_expire_EXPECT := peer node of a dead life granted after peer-down
fwd_link_one_level_EDIT := s/TWO_LEVELS: true;/TWO_LEVELS: false;/; s/TRAFFIC: true;/TRAFFIC: false;/; \
  $(PLAN_LEVELS); $(NO_HOLD)
fwd_link_one_level_EXPECT := more clean-ups than resets
fwd_link_answer_state_EDIT := s/STATE_IN_ANSWER: true;/STATE_IN_ANSWER: false;/
fwd_link_answer_state_EXPECT := one wait per thread
fwd_link_early_wake_EDIT := s/KEEP_EARLY_WAKE: true;/KEEP_EARLY_WAKE: false;/
fwd_link_early_wake_EXPECT := peer-busy matches an open acquire
fwd_link_fifo_depth_EDIT := s/FIFO_DEPTH: 2;/FIFO_DEPTH: 1;/
fwd_link_fifo_depth_EXPECT := answer FIFO overflow

.PHONY: all dqueue fwd clean
.SECONDARY:

all: $(MODELS:%=$(BUILD)/%.passed) $(VARIANTS:%=$(BUILD)/%.failed)

# The pipeline model with a fourth operation in the second D queue entry. It takes far
# longer than the five minutes that a model may run, so it is not part of all.
mem_pipeline_dqueue_EDIT := s/D_EXTRA: 0;/D_EXTRA: 1;/

dqueue: $(BUILD)/mem_pipeline_dqueue.passed

# The forwarding model and its fault copies alone
fwd: $(BUILD)/fwd_link.passed $(FWD_VARIANTS:%=$(BUILD)/%.failed)

$(BUILD):
	mkdir -p $@

$(MODELS:%=$(BUILD)/%.m): $(BUILD)/%.m: %.m | $(BUILD)
	cp $< $@

$(BUILD)/coh_messages_%.m: coh_messages.m | $(BUILD)
	sed '$($(notdir $(basename $@))_EDIT)' $< > $@
	! cmp -s $< $@

$(BUILD)/mem_pipeline_%.m: mem_pipeline.m | $(BUILD)
	sed '$($(notdir $(basename $@))_EDIT)' $< > $@
	! cmp -s $< $@

$(BUILD)/fwd_link_%.m: fwd_link.m | $(BUILD)
	sed '$($(notdir $(basename $@))_EDIT)' $< > $@
	! cmp -s $< $@

$(BUILD)/%.c: $(BUILD)/%.m
	$(RUMUR) --quiet --threads $(THREADS) --set-capacity $(SET_BYTES) --output $@ $<

$(BUILD)/%.checker: $(BUILD)/%.c
	$(CC) $(CFLAGS) -o $@ $< $(LDLIBS)

# RUNS
$(BUILD)/%.passed: $(BUILD)/%.checker
	@start=$$(date +%s); $< > $(BUILD)/$*.log 2>&1; status=$$?; end=$$(date +%s); \
	if [ $$status -eq 0 ] && grep -q 'No error found' $(BUILD)/$*.log; then \
	  echo "$*: no error found, $$(grep 'rules fired in' $(BUILD)/$*.log | tail -n 1 | sed 's/^[[:space:]]*//; s/\.$$//'), $$((end - start)) s wall"; \
	  touch $@; \
	else \
	  grep -v '^\s*$$' $(BUILD)/$*.log | grep -v 'explored in\|liveness constraints' | tail -n 40; \
	  echo "$*: FAILED, see $(BUILD)/$*.log"; exit 1; \
	fi

$(BUILD)/%.failed: $(BUILD)/%.checker
	@$< > $(BUILD)/$*.log 2>&1; \
	if grep -q 'error(s) found' $(BUILD)/$*.log && grep -q "$($*_EXPECT)" $(BUILD)/$*.log; then \
	  echo "$*: fails as expected ($($*_EXPECT)), trace in $(BUILD)/$*.log"; \
	  touch $@; \
	else \
	  grep -v '^\s*$$' $(BUILD)/$*.log | grep -v 'explored in\|liveness constraints' | tail -n 20; \
	  echo "$*: expected the error \"$($*_EXPECT)\", see $(BUILD)/$*.log"; exit 1; \
	fi

clean:
	rm -rf $(BUILD)
