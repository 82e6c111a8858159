RUMUR ?= rumur
CC ?= cc
CFLAGS ?= -std=c11 -O2 -mcx16
LDLIBS ?= -lpthread
THREADS ?= 2
SET_BYTES ?= 1073741824
BUILD ?= $(abspath $(CURDIR)/../build/model)

MODELS := coh_messages mem_pipeline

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

.PHONY: all dqueue clean
.SECONDARY:

all: $(MODELS:%=$(BUILD)/%.passed) $(VARIANTS:%=$(BUILD)/%.failed)

# The pipeline model with a fourth operation in the second D queue entry. It takes far
# longer than the five minutes that a model may run, so it is not part of all.
mem_pipeline_dqueue_EDIT := s/D_EXTRA: 0;/D_EXTRA: 1;/

dqueue: $(BUILD)/mem_pipeline_dqueue.passed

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
