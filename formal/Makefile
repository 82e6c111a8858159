SBY ?= sby
BUILD ?= ../build/formal
RUNS := lock_bmc mem_bmc lock_cover mem_cover mem_prove
RUNS += lock_prove lock_mutex lock_broadcast lock_peerdowncover
RUNS += lock_forward lock_forwardcover
TRIALS := lock_induct
TRIALS += lock_pdr
LOCK_STEPS := base onewriter writeralone wakeowed queuefresh onewakekind countconserved grantsfirst \
	overflow grantnotwaiting mutexaftergrant requeueontime requeuelands descriptors holders semaphore moves \
	stage1 waits walkbit0 walkbit1 walkbit2 walkbit3 walkbit4 walkbit5 walkbit6 walkbit8 queuebit0 \
	queuebit1 queuebit2 queuebit3 queuebit5 queuebit6 queuebit7 queuebit8 queuebit9 queuebit10 \
	queuebit11 queuebit12 queuebit13 queuebit14
LOCK_TRIED := walks queues walkbit2bz queuebit3bz timedbase grantintime timeoutontime \
	waitbounded deadlines
TRIALS += $(LOCK_STEPS:%=lockstep_%) $(LOCK_TRIED:%=lockstep_%)

.PHONY: all $(RUNS) $(TRIALS) lockstep clean

all: $(RUNS)

# Each run must end in PASS. FAIL, UNKNOWN, TIMEOUT and ERROR all stop make.
$(RUNS) $(TRIALS): %:
	@mkdir -p $(BUILD)
	$(SBY) -f -d $(BUILD)/$* $(firstword $(subst _, ,$*)).sby $(lastword $(subst _, ,$*))

lockstep: $(LOCK_STEPS:%=lockstep_%)

clean:
	rm -rf $(BUILD)
