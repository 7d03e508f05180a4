# ============================================================================
# Makefile
# Register block unit testbench
# ============================================================================

SHELL     := /bin/bash
ROOT      := $(abspath ../../..)
BUILD     ?= $(ROOT)/build/regs
VERILATOR ?= verilator
JOBS      ?= 2
SEED      ?= 1
COPT      ?= -O0

RTL       := $(ROOT)/rtl/top/cvh_regs.v $(ROOT)/rtl/slice/cvh_err.v
CHK       := $(ROOT)/rtl/chk/cvh_regs_chk.sv
INCLUDES  := $(ROOT)/rtl/include/cvh_defs.vh $(ROOT)/rtl/include/cvh_regs.vh

VFLAGS    := --binary --timing --assert --x-assign unique --x-initial unique \
             -Wno-lint -Wno-style -I$(ROOT)/rtl/include \
             --build-jobs $(JOBS) -MAKEFLAGS "OPT_FAST=$(COPT) OPT_SLOW=-O0" -o sim

# Wall-clock and CPU time of a build, printed after it
timed = TIMEFORMAT="time build $(1): %0R s, cpu %0U s user %0S s system" && time

.PHONY: all test clean

all: $(BUILD)/sf256/sim $(BUILD)/full/sim $(BUILD)/l8/sim

$(BUILD)/sf256/sim: tb_regs.sv $(RTL) $(CHK) $(INCLUDES)
	@rm -f $@
	@mkdir -p $(dir $@)
	$(call timed,regs sf256) $(VERILATOR) $(VFLAGS) --Mdir $(dir $@) --top-module tb_regs -GSF_SETS=256 \
	  tb_regs.sv $(RTL) $(CHK)

$(BUILD)/full/sim: tb_regs.sv $(RTL) $(CHK) $(INCLUDES)
	@rm -f $@
	@mkdir -p $(dir $@)
	$(call timed,regs full) $(VERILATOR) $(VFLAGS) --Mdir $(dir $@) --top-module tb_regs -GSF_SETS=8192 \
	  tb_regs.sv $(RTL) $(CHK)

# The identification register at a reduced size
$(BUILD)/l8/sim: tb_regs.sv $(RTL) $(CHK) $(INCLUDES)
	@rm -f $@
	@mkdir -p $(dir $@)
	$(call timed,regs l8) $(VERILATOR) $(VFLAGS) --Mdir $(dir $@) --top-module tb_regs -GSF_SETS=256 \
	  -GTRACKERS=8 -GVICTIMS=16 -GMEM_READS=8 tb_regs.sv $(RTL) $(CHK)

test: all
	./run.sh $(BUILD) $(SEED)

clean:
	rm -rf $(BUILD)
