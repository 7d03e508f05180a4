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

RUMUR_FLAGS := --threads $(THREADS)

# ----------------------------------------------------------------------------
# Configurations
# ----------------------------------------------------------------------------
# msg_race     : 3 cores, 1 line, memory errors (file defaults)
# msg_recall   : 2 cores, 2 lines in one 1-way set, no memory errors or
#                silent drops
# pipe_ack     : 2 lines in one 1-way set, no errors
# pipe_recover : 1 line in each of 2 sets, uncorrectable entries, no WriteBack
# pipe_queue   : scrubber passes only, 6 sets in 2 banks
CHECKS := msg_race msg_recall pipe_ack pipe_recover pipe_queue

SED_msg_race     :=
SED_msg_recall   := -e 's/^\(  CORES *\): 3;/\1: 2;/' \
                    -e 's/^\(  LINES *\): 1;/\1: 2;/' \
                    -e 's/^\(  MEMORY_ERRORS *\): true;/\1: false;/' \
                    -e 's/^\(  SILENT_DROP *\): true;/\1: false;/'
SED_pipe_ack     := -e 's/^\(  LINES *\): 3;/\1: 2;/' \
                    -e 's/^\(  SETS *\): 2;/\1: 1;/' \
                    -e 's/^\(  ERRORS *\): true;/\1: false;/'
SED_pipe_recover := -e 's/^\(  LINES *\): 3;/\1: 2;/' \
                    -e 's/^\(  RELEASES *\): true;/\1: false;/'
SED_pipe_queue   := -e 's/^\(  LINES *\): 3;/\1: 1;/' \
                    -e 's/^\(  SETS *\): 2;/\1: 6;/' \
                    -e 's/^\(  BANKS *\): 1;/\1: 2;/' \
                    -e 's/^\(  SCRUB_SETS *\): 0;/\1: 6;/' \
                    -e 's/^\(  REQUESTS *\): true;/\1: false;/' \
                    -e 's/^\(  RELEASES *\): true;/\1: false;/' \
                    -e 's/^\(  ERRORS *\): true;/\1: false;/'

SRC_msg_race     := cvh_msg.m
SRC_msg_recall   := cvh_msg.m
SRC_pipe_ack     := cvh_pipe.m
SRC_pipe_recover := cvh_pipe.m
SRC_pipe_queue   := cvh_pipe.m

# The message model stops at a state with no enabled rule. The pipeline
# model always has a clock, so it stops at a state that no rule changes.
DEADLOCK_msg_race     := stuck
DEADLOCK_msg_recall   := stuck
DEADLOCK_pipe_ack     := stuttering
DEADLOCK_pipe_recover := stuttering
DEADLOCK_pipe_queue   := stuttering

# ----------------------------------------------------------------------------
# Known counterexamples: each option turned off must fail as named
# ----------------------------------------------------------------------------
CEX := cex_grant_order cex_cam_release cex_wait_recheck cex_queue_credits \
       cex_upgrade_clean cex_no_interlock cex_ack_hazard cex_ack_names \
       cex_buffer_way cex_recover_acks cex_recover_buffers

SRC_cex_grant_order    := cvh_msg.m
SED_cex_grant_order    := -e 's/^\(  GRANT_BEFORE_DATA *\): true;/\1: false;/' \
                          -e 's/^\(  CORES *\): 3;/\1: 2;/'
WANT_cex_grant_order   := Grant without an exclusive request
DEADLOCK_cex_grant_order := stuck

SRC_cex_cam_release    := cvh_pipe.m
SED_cex_cam_release    := $(SED_pipe_ack) \
                          -e 's/^\(  CAM_SKIPS_RELEASE *\): true;/\1: false;/'
WANT_cex_cam_release   := invariant "chain wakes" failed

SRC_cex_wait_recheck   := cvh_pipe.m
SED_cex_wait_recheck   := $(SED_pipe_ack) \
                          -e 's/^\(  WAIT_RECHECK *\): true;/\1: false;/'
WANT_cex_wait_recheck  := invariant "way wait wakes" failed

SRC_cex_queue_credits  := cvh_pipe.m
SED_cex_queue_credits  := $(SED_pipe_queue) \
                          -e 's/^\(  QUEUE_CREDITS *\): true;/\1: false;/'
WANT_cex_queue_credits := invariant "rows per bank" failed

SRC_cex_buffer_way     := cvh_pipe.m
SED_cex_buffer_way     := $(SED_pipe_ack) \
                          -e 's/^\(  BUFFER_KEEPS_WAY *\): true;/\1: false;/'
WANT_cex_buffer_way    := invariant "recalled line has no live transaction" failed

SRC_cex_recover_acks   := cvh_pipe.m
SED_cex_recover_acks   := $(SED_pipe_recover) \
                          -e 's/^\(  RECOVERY_WAITS_ACKS *\): true;/\1: false;/'
WANT_cex_recover_acks  := invariant "single writer" failed

SRC_cex_recover_buffers  := cvh_pipe.m
SED_cex_recover_buffers  := $(SED_pipe_recover) \
                            -e 's/^\(  RECOVERY_WAITS_BUFFERS *\): true;/\1: false;/'
WANT_cex_recover_buffers := SnpInvalidateSet to a granted core

# Faults put back in on purpose, to show the properties can fail
SRC_cex_upgrade_clean  := cvh_msg.m
SED_cex_upgrade_clean  := -e 's/^\(      trk\[l\].dirty :=\) sf\[l\].state = SF_O;/\1 false;/' \
                          -e 's/^\(  CORES *\): 3;/\1: 2;/'
WANT_cex_upgrade_clean := stale CompData
DEADLOCK_cex_upgrade_clean := stuck

SRC_cex_no_interlock   := cvh_pipe.m
SED_cex_no_interlock   := $(SED_pipe_ack) \
                          -e 's/^  if set_in_flight(s) then/  if false then/'
WANT_cex_no_interlock  := invariant "interlock" failed

# The hazard compare misses the CompAck table.
SRC_cex_ack_hazard     := cvh_pipe.m
SED_cex_ack_hazard     := $(SED_pipe_ack) \
                          -e 's/^\(      elsif\) exists i : ack_t do acks\[i\].valid & acks\[i\].line = n.line end then/\1 false then/'
WANT_cex_ack_hazard    := lookup while another transaction of the line is live

# A tracker with a table entry sends its snoop and Grant at once.
SRC_cex_ack_names      := cvh_pipe.m
SED_cex_ack_names      := $(SED_pipe_recover) \
                          -e 's/^\(  return\) exists i : ack_t do acks\[i\].valid & acks\[i\].trk = t end;/\1 false;/'
WANT_cex_ack_names     := CompAck for another transaction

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
	$(RUMUR) $(RUMUR_FLAGS) --deadlock-detection $(or $(DEADLOCK_$*),stuttering) --output $@ $<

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
