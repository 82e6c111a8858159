SBY ?= sby
BUILD ?= ../build/formal
RUNS := lock_bmc mem_bmc lock_cover mem_cover mem_prove
RUNS += lock_prove
TRIALS := lock_induct
TRIALS += lock_pdr

.PHONY: all $(RUNS) $(TRIALS) clean

all: $(RUNS)

# Each run must end in PASS. FAIL, UNKNOWN, TIMEOUT and ERROR all stop make.
$(RUNS) $(TRIALS): %:
	@mkdir -p $(BUILD)
	$(SBY) -f -d $(BUILD)/$* $(firstword $(subst _, ,$*)).sby $(lastword $(subst _, ,$*))

clean:
	rm -rf $(BUILD)
