SBY ?= sby
BUILD ?= ../build/formal
RUNS := lock_bmc mem_bmc lock_cover mem_cover mem_prove
RUNS += lock_prove
TRIALS := lock_induct
TRIALS += lock_pdr
LOCK_STEPS := base onewriter writeralone wakeowed queuefresh onewakekind descriptors holders \
	stage1 walks queues waits
TRIALS += $(LOCK_STEPS:%=lockstep_%)

.PHONY: all $(RUNS) $(TRIALS) lockstep clean

all: $(RUNS)

# Each run must end in PASS. FAIL, UNKNOWN, TIMEOUT and ERROR all stop make.
$(RUNS) $(TRIALS): %:
	@mkdir -p $(BUILD)
	$(SBY) -f -d $(BUILD)/$* $(firstword $(subst _, ,$*)).sby $(lastword $(subst _, ,$*))

lockstep: $(LOCK_STEPS:%=lockstep_%)

clean:
	rm -rf $(BUILD)
