# ============================================================================
# Makefile
# I/O bridge unit testbench
# ============================================================================

SHELL     := /bin/bash
ROOT      := $(abspath ../../..)
BUILD     ?= $(ROOT)/build/iobridge
VERILATOR ?= verilator
JOBS      ?= 2
COPT      ?= -O1

RTL       := $(wildcard $(ROOT)/rtl/top/cvh_iobridge*.v) $(ROOT)/rtl/common/cvh_fifo.v \
             $(ROOT)/rtl/common/cvh_rr_arb.v $(ROOT)/rtl/common/cvh_ram_1r1w.v
CHK       := $(wildcard $(ROOT)/rtl/chk/cvh_iobridge*_chk.sv) $(ROOT)/rtl/chk/cvh_fifo_chk.sv
INCLUDES  := $(ROOT)/rtl/include/cvh_defs.vh

VFLAGS    := --binary --timing --assert --x-assign unique --x-initial unique \
             -Wno-lint -Wno-style -Wwarn-PINMISSING -Werror-PINMISSING -I$(ROOT)/rtl/include \
             --build-jobs $(JOBS) -MAKEFLAGS "OPT_FAST=$(COPT) OPT_SLOW=-O0" -o sim

# Wall-clock and CPU time of a build, printed after it
timed = TIMEFORMAT="time build $(1): %0R s, cpu %0U s user %0S s system" && time

.PHONY: all test clean

all: $(BUILD)/iobridge/sim

$(BUILD)/iobridge/sim: tb_iobridge.sv $(RTL) $(CHK) $(INCLUDES)
	@rm -f $@
	@mkdir -p $(dir $@)
	@test -f $(ROOT)/rtl/top/cvh_iobridge.v || { echo "missing rtl/top/cvh_iobridge.v"; exit 1; }
	$(call timed,iobridge) $(VERILATOR) $(VFLAGS) --Mdir $(dir $@) --top-module tb_iobridge tb_iobridge.sv $(RTL) $(CHK)

test: all
	$(ROOT)/dv/unit/run.sh $(BUILD) tests.txt

clean:
	rm -rf $(BUILD)
