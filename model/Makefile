# ============================================================================
# Makefile
# Protocol and pipeline model checks with rumur
# ============================================================================

MODEL_DIR := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))
BUILD     ?= $(abspath $(MODEL_DIR)/../build/model)

RUMUR     ?= rumur
CC        ?= cc
CFLAGS    := -O2 -mcx16
THREADS   ?= 2
TIME_OUT  ?= 300

RUMUR_FLAGS := --threads $(THREADS) --deadlock-detection stuck

# ----------------------------------------------------------------------------
# Configurations
# ----------------------------------------------------------------------------
# msg_race   : 3 cores, 1 line, memory errors (file defaults)
# msg_recall : 2 cores, 2 lines in one 1-way set, no memory errors
# pipe       : 3 trackers, 2 lines in one set and 1 in another, 1 way
CHECKS := msg_race msg_recall pipe

SED_msg_race   :=
SED_msg_recall := -e 's/^\(  CORES *\): 3;/\1: 2;/' \
                  -e 's/^\(  LINES *\): 1;/\1: 2;/' \
                  -e 's/^\(  MEMORY_ERRORS *\): true;/\1: false;/'
SED_pipe       :=

SRC_msg_race   := cvh_msg.m
SRC_msg_recall := cvh_msg.m
SRC_pipe       := cvh_pipe.m

# ----------------------------------------------------------------------------
# Known counterexamples: each option turned off must fail as named
# ----------------------------------------------------------------------------
CEX := cex_grant_order cex_cam_release cex_wait_recheck cex_queue_credits \
       cex_upgrade_clean cex_no_interlock

SRC_cex_grant_order    := cvh_msg.m
SED_cex_grant_order    := -e 's/^\(  GRANT_BEFORE_DATA *\): true;/\1: false;/' \
                          -e 's/^\(  CORES *\): 3;/\1: 2;/'
WANT_cex_grant_order   := Grant without an exclusive request

SRC_cex_cam_release    := cvh_pipe.m
SED_cex_cam_release    := -e 's/^\(  CAM_SKIPS_RELEASE *\): true;/\1: false;/'
WANT_cex_cam_release   := invariant "chain wakes" failed

SRC_cex_wait_recheck   := cvh_pipe.m
SED_cex_wait_recheck   := -e 's/^\(  WAIT_RECHECK *\): true;/\1: false;/'
WANT_cex_wait_recheck  := invariant "way wait wakes" failed

# A third set is needed before three passes can be in flight.
SRC_cex_queue_credits  := cvh_pipe.m
SED_cex_queue_credits  := -e 's/^\(  QUEUE_CREDITS *\): true;/\1: false;/' \
                          -e 's/^\(  QUEUE_DEPTH *\): 2;/\1: 1;/' \
                          -e 's/^\(  LINES *\): 3;/\1: 4;/' \
                          -e 's/^\(  SETS *\): 2;/\1: 3;/' \
                          -e 's/^\(    return \)1;/\1l - 1;/'
WANT_cex_queue_credits := write queue overflow

# Faults put back in on purpose, to show the properties can fail
SRC_cex_upgrade_clean  := cvh_msg.m
SED_cex_upgrade_clean  := -e 's/^\(      trk\[l\].dirty :=\) sf\[l\].state = SF_O;/\1 false;/' \
                          -e 's/^\(  CORES *\): 3;/\1: 2;/'
WANT_cex_upgrade_clean := stale CompData

SRC_cex_no_interlock   := cvh_pipe.m
SED_cex_no_interlock   := -e 's/^\(  return\) exists k : stage_t do pipe.*/\1 false;/'
WANT_cex_no_interlock  := invariant "interlock" failed

# ============================================================================
# Targets
# ============================================================================
.PHONY: all counterexamples clean
.SECONDARY:
.DELETE_ON_ERROR:

all: $(addprefix $(BUILD)/,$(addsuffix .pass,$(CHECKS)))
	@printf '%-12s %12s %8s  %s\n' model states seconds verdict
	@for c in $(CHECKS); do cat $(BUILD)/$$c.pass; done

counterexamples: $(addprefix $(BUILD)/,$(addsuffix .cex,$(CEX)))
	@for c in $(CEX); do cat $(BUILD)/$$c.cex; done

$(BUILD):
	mkdir -p $@

$(BUILD)/%.m: $(MODEL_DIR)cvh_msg.m $(MODEL_DIR)cvh_pipe.m $(MODEL_DIR)Makefile | $(BUILD)
	sed -e '' $(SED_$*) $(MODEL_DIR)$(SRC_$*) > $@

$(BUILD)/%.c: $(BUILD)/%.m
	$(RUMUR) $(RUMUR_FLAGS) --output $@ $<

$(BUILD)/%.bin: $(BUILD)/%.c
	$(CC) $(CFLAGS) -o $@ $< -lpthread

# Run one check. A model that fails or runs past TIME_OUT fails the target.
$(BUILD)/%.pass: $(BUILD)/%.bin
	@rm -f $@
	@start=$$(date +%s); \
	timeout $(TIME_OUT) $< > $(BUILD)/$*.log 2>&1; rc=$$?; \
	end=$$(date +%s); \
	states=$$(sed -n 's/^[[:space:]]*\([0-9]*\) states, .*/\1/p' $(BUILD)/$*.log | tail -1); \
	if [ $$rc -eq 0 ] && grep -q 'No error found' $(BUILD)/$*.log; then \
	  printf '%-12s %12s %8s  %s\n' $* "$$states" $$((end - start)) pass > $@; \
	else \
	  printf '%-12s %12s %8s  %s\n' $* "$$states" $$((end - start)) FAIL; \
	  grep -A2 'error trace for' $(BUILD)/$*.log || echo "timed out or crashed, see $(BUILD)/$*.log"; \
	  exit 1; \
	fi

# A counterexample run passes only if the checker reports the named failure.
$(BUILD)/%.cex: $(BUILD)/%.bin
	@rm -f $@
	@timeout $(TIME_OUT) $< > $(BUILD)/$*.log 2>&1; \
	if grep -qF '$(WANT_$*)' $(BUILD)/$*.log; then \
	  printf '%-20s reproduced: %s\n' $* '$(WANT_$*)' > $@; \
	else \
	  echo "$*: expected '$(WANT_$*)', see $(BUILD)/$*.log"; \
	  exit 1; \
	fi

clean:
	rm -rf $(BUILD)
