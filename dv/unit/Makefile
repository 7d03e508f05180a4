# ============================================================================
# Makefile
# Unit testbench builds with Verilator
# ============================================================================

SHELL     := /bin/bash
ROOT      := $(abspath ../..)
BUILD     ?= $(ROOT)/build/unit
VERILATOR ?= verilator
JOBS      ?= 2
COPT      ?= -O0

# Benches whose tests run ten to twenty times longer at -O0 are built at -O1.
# These levels also hold when COPT is given (the mutant runner gives -O0),
# because there the long test runs cost more than the compile saves. A level
# for one bench is set with COPT_<bench>.
#
# The level goes in OPT_FAST alone. In CFLAGS it would also apply to the
# start-up code and to the Verilator run-time files, and those files would
# then differ between benches and miss in the compiler cache.
COPT_sf_full ?= -O1
COPT_tracker ?= -O1
COPT_homeop  ?= -O1
copt = $(or $(COPT_$(1)),$(COPT))

# Wall-clock and CPU time of a build, printed after it
timed = TIMEFORMAT="time build $(1): %0R s, cpu %0U s user %0S s system" && time

INCLUDE   := $(ROOT)/rtl/include
COMMON    := $(wildcard $(ROOT)/rtl/common/*.v)
SF_RTL    := $(wildcard $(ROOT)/rtl/slice/cvh_sf*.v)
SF_CHK    := $(wildcard $(ROOT)/rtl/chk/cvh_sf*_chk.sv)
TRK_RTL   := $(wildcard $(ROOT)/rtl/slice/cvh_tracker*.v)
TRK_CHK   := $(wildcard $(ROOT)/rtl/chk/cvh_tracker_chk.sv)

# Random initial state comes from +verilator+rand+reset+2 at run time
VFLAGS    := --binary --timing --assert --x-assign unique --x-initial unique \
             -Wno-lint -Wno-style -Wno-MULTIDRIVEN --unroll-count 4 -Wwarn-PINMISSING -Werror-PINMISSING -I$(INCLUDE) \
             -y $(ROOT)/rtl/common -y $(ROOT)/rtl/slice +libext+.v \
             --build-jobs $(JOBS) -o sim

.PHONY: all sf sf_full tracker homeop mem mem_pool2 clean

all: sf sf_full tracker homeop mem mem_pool2

sf: $(BUILD)/sf/sim
sf_full: $(BUILD)/sf_full/sim
tracker: $(BUILD)/tracker/sim
mem: $(BUILD)/mem/sim
mem_pool2: $(BUILD)/mem_pool2/sim

$(BUILD)/sf/sim: tb_sf.sv cvh_ram_upset.sv $(SF_RTL) $(SF_CHK) $(COMMON)
	@rm -f $@
	@mkdir -p $(dir $@)
	@test -f $(ROOT)/rtl/slice/cvh_sf.v || { echo "missing rtl/slice/cvh_sf.v"; exit 1; }
	$(call timed,sf) $(VERILATOR) $(VFLAGS) -MAKEFLAGS "OPT_FAST=$(call copt,sf) OPT_SLOW=-O0" --Mdir $(BUILD)/sf --top-module tb_sf -GSF_SETS=256 \
	  tb_sf.sv cvh_ram_upset.sv $(SF_CHK)

$(BUILD)/sf_full/sim: tb_sf.sv cvh_ram_upset.sv $(SF_RTL) $(SF_CHK) $(COMMON)
	@rm -f $@
	@mkdir -p $(dir $@)
	@test -f $(ROOT)/rtl/slice/cvh_sf.v || { echo "missing rtl/slice/cvh_sf.v"; exit 1; }
	$(call timed,sf_full) $(VERILATOR) $(VFLAGS) -MAKEFLAGS "OPT_FAST=$(call copt,sf_full) OPT_SLOW=-O0" --Mdir $(BUILD)/sf_full --top-module tb_sf -GSF_SETS=8192 \
	  tb_sf.sv cvh_ram_upset.sv $(SF_CHK)

$(BUILD)/tracker/sim: tb_tracker.sv $(TRK_RTL) $(TRK_CHK) $(COMMON)
	@rm -f $@
	@mkdir -p $(dir $@)
	@test -f $(ROOT)/rtl/slice/cvh_tracker.v || { echo "missing rtl/slice/cvh_tracker.v"; exit 1; }
	$(call timed,tracker) $(VERILATOR) $(VFLAGS) -MAKEFLAGS "OPT_FAST=$(call copt,tracker) OPT_SLOW=-O0" --Mdir $(BUILD)/tracker --top-module tb_tracker \
	  tb_tracker.sv $(TRK_CHK)

# Far atomics and I/O line operations on a whole slice
SLICE_RTL := $(wildcard $(ROOT)/rtl/slice/cvh_*.v)
SLICE_CHK := $(filter-out %/cvh_regs_chk.sv,$(wildcard $(ROOT)/rtl/chk/cvh_*_chk.sv))

homeop: $(BUILD)/homeop/sim

$(BUILD)/homeop/sim: tb_homeop.sv $(SLICE_RTL) $(SLICE_CHK) $(COMMON)
	@rm -f $@
	@mkdir -p $(dir $@)
	@test -f $(ROOT)/rtl/slice/cvh_homeop.v || { echo "missing rtl/slice/cvh_homeop.v"; exit 1; }
	$(call timed,homeop) $(VERILATOR) $(VFLAGS) -MAKEFLAGS "OPT_FAST=$(call copt,homeop) OPT_SLOW=-O0" --Mdir $(BUILD)/homeop --top-module tb_homeop tb_homeop.sv \
	  $(SLICE_CHK)

# Memory port
MEM_RTL   := $(wildcard $(ROOT)/rtl/slice/cvh_mem*.v)
MEM_CHK   := $(wildcard $(ROOT)/rtl/chk/cvh_mem*_chk.sv) $(ROOT)/rtl/chk/cvh_fifo_chk.sv

$(BUILD)/mem/sim: tb_mem.sv $(MEM_RTL) $(MEM_CHK) $(COMMON)
	@rm -f $@
	@mkdir -p $(dir $@)
	$(call timed,mem) $(VERILATOR) $(VFLAGS) -MAKEFLAGS "OPT_FAST=$(call copt,mem) OPT_SLOW=-O0" --Mdir $(BUILD)/mem --top-module tb_mem \
	  tb_mem.sv $(MEM_CHK)

# Pool of two reads, to fill it with three trackers
$(BUILD)/mem_pool2/sim: tb_mem.sv $(MEM_RTL) $(MEM_CHK) $(COMMON)
	@rm -f $@
	@mkdir -p $(dir $@)
	$(call timed,mem_pool2) $(VERILATOR) $(VFLAGS) -MAKEFLAGS "OPT_FAST=$(call copt,mem_pool2) OPT_SLOW=-O0" --Mdir $(BUILD)/mem_pool2 --top-module tb_mem -GMEM_READS=2 \
	  tb_mem.sv $(MEM_CHK)

clean:
	rm -rf $(BUILD)
