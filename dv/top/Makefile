# ============================================================================
# Makefile
# Verilator build and run of the top-level testbench
# ============================================================================
SHELL     := /bin/bash
ROOT      := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
BUILD     ?= $(ROOT)/build/top
SIZES     ?= l16 sf256 full$(if $(filter 1,$(LONG)), l8)
JOBS      ?= 2
COPT      ?= -O1
COPT_full ?= -Og
VERILATOR ?= verilator

# ----------------------------------------------------------------------------
# Sources
# ----------------------------------------------------------------------------
TB_DIR     := $(ROOT)/dv/top
TB_SOURCES := $(TB_DIR)/tb_main.cpp $(TB_DIR)/tb_core.cpp $(TB_DIR)/tb_xbar.cpp \
              $(TB_DIR)/tb_mem.cpp $(TB_DIR)/tb_ref.cpp $(TB_DIR)/tb_tests.cpp
TB_SOURCES += $(TB_DIR)/tb_tests_perf.cpp $(TB_DIR)/tb_tests_recovery.cpp
TB_SOURCES += $(TB_DIR)/tb_apb.cpp $(TB_DIR)/tb_dma.cpp $(TB_DIR)/tb_tests_errors.cpp $(TB_DIR)/tb_tests_io.cpp
TB_SOURCES += $(TB_DIR)/tb_tests_dpath.cpp $(TB_DIR)/tb_tests_memory.cpp $(TB_DIR)/tb_tests_databuf.cpp
TB_SOURCES += $(TB_DIR)/tb_tests_ordering.cpp
TB_SOURCES += $(TB_DIR)/tb_tests_protocol.cpp
TB_SOURCES += $(TB_DIR)/tb_tests_refuse.cpp
TB_SOURCES += $(TB_DIR)/tb_tests_recall_compare.cpp $(TB_DIR)/tb_tests_mem_protocol.cpp
TB_SOURCES += $(TB_DIR)/tb_tests_retry.cpp
TB_SOURCES += $(TB_DIR)/tb_proto.cpp
TB_SOURCES += $(TB_DIR)/tb_tests_env_rules.cpp
TB_SOURCES += $(TB_DIR)/tb_tests_completion.cpp
TB_SOURCES += $(TB_DIR)/tb_tests_reset.cpp
TB_SOURCES += $(TB_DIR)/tb_tests_requester.cpp
TB_SOURCES += $(TB_DIR)/tb_tests_late.cpp
TB_HOOKS   := $(TB_DIR)/tb_hooks.sv
TB_HEADERS := $(wildcard $(TB_DIR)/*.h)
RTL_FILES  := $(wildcard $(ROOT)/rtl/*.f $(ROOT)/rtl/*/*.v $(ROOT)/rtl/*/*.sv $(ROOT)/rtl/include/*.vh)

# The design list is used once it exists; before that the top file alone elaborates
DESIGN     := $(if $(wildcard $(ROOT)/rtl/cvh_top.f),-f rtl/cvh_top.f,rtl/top/cvh_top.v)
CHECKERS   := $(if $(wildcard $(ROOT)/rtl/cvh_chk.f),-f rtl/cvh_chk.f,)
PROBES     := $(TB_DIR)/cvh_trk_probe.sv

# Verilator runs from the root and is given relative paths, because file names
# end up in the generated code and must match across copies of the tree for
# the compiler cache to hit
REL         = $(patsubst $(ROOT)/%,%,$(1))

SETS_sf256 := 256
SETS_full  := 8192
SETS_l16   := 256
SETS_l8    := 256

# Reduced slices of the layout flow. The release sizes pass nothing, so their
# command lines, and with them the compiler cache entries, stay as they were.
PARAMS_l16 := -GTRACKERS=16 -GVICTIMS=16 -GMEM_READS=12
PARAMS_l8  := -GTRACKERS=8 -GVICTIMS=16 -GMEM_READS=8
DEFS_l16   := -DTB_TRACKERS=16 -DTB_VICTIMS=16 -DTB_MEM_READS=12
DEFS_l8    := -DTB_TRACKERS=8 -DTB_VICTIMS=16 -DTB_MEM_READS=8

# One object per generated file, so that the compiler cache serves every file
# a copy of the tree leaves unchanged. The optimization level goes in OPT_FAST
# alone, because one in CFLAGS would come last and also apply to the code that
# runs once at start-up.
VFLAGS := --cc --exe --build -j $(JOBS) --output-groups 0 --top-module cvh_top -Irtl/include \
          --assert --x-assign unique --x-initial unique -Wno-fatal -Wno-lint -Wno-style --unroll-count 4 \
          -CFLAGS "-std=c++17 -I$(TB_DIR)"

# Sizes named in COVERAGE are built with line, branch and cover-property
# points, and each run of them writes a data file at its end. make test names
# sf256. The mutant copies name none. Expression points (COVER_EXPR=1) make a
# test three to four times slower again, so only make coverage adds them.
COVERAGE    ?=
COVER_EXPR  ?= 0
COVER_FLAGS := --coverage-line --coverage-user $(if $(filter 1,$(COVER_EXPR)),--coverage-expr) -CFLAGS -DTB_COVERAGE

# The full-size model runs only a few short tests, so it is built at -Og, which
# compiles in a quarter less time than -O1 and runs those tests a fifth slower.
# A level given on the command line applies to every size.
copt = $(if $(filter command line,$(origin COPT)),$(COPT),$(or $(COPT_$(1)),$(COPT)))

# ----------------------------------------------------------------------------
# Targets
# ----------------------------------------------------------------------------
.PHONY: all test clean FORCE
.PRECIOUS: $(BUILD)/%/options

all: $(foreach size,$(SIZES),$(BUILD)/$(size)/Vcvh_top)

# A size that changes between a plain and a coverage build is built again
$(BUILD)/%/options: FORCE
	@mkdir -p $(@D)
	@echo "$(if $(filter $*,$(COVERAGE)),$(COVER_FLAGS))" | cmp -s - $@ || echo "$(if $(filter $*,$(COVERAGE)),$(COVER_FLAGS))" > $@

$(BUILD)/%/Vcvh_top: $(TB_SOURCES) $(TB_HEADERS) $(TB_HOOKS) $(RTL_FILES) $(PROBES) $(TB_DIR)/Makefile $(BUILD)/%/options
	@mkdir -p $(BUILD)/$*
	cd $(ROOT) && TIMEFORMAT="time build $*: %0R s, cpu %0U s user %0S s system" && \
	time $(VERILATOR) $(VFLAGS) -MAKEFLAGS "OPT_FAST=$(call copt,$*) OPT_SLOW=-O0" -GSF_SETS=$(SETS_$*) $(PARAMS_$*) \
	  $(if $(filter $*,$(COVERAGE)),$(COVER_FLAGS)) -CFLAGS "-DTB_SF_SETS=$(SETS_$*)$(if $(DEFS_$*), $(DEFS_$*))" --Mdir $(BUILD)/$* -o Vcvh_top \
	  $(DESIGN) $(CHECKERS) $(call REL,$(PROBES) $(TB_HOOKS) $(TB_SOURCES)) > $(BUILD)/$*/build.log 2>&1 \
	  || (tail -40 $(BUILD)/$*/build.log; exit 1)

test: all
	python3 $(TB_DIR)/run_tests.py --build $(BUILD) --jobs $(JOBS)

clean:
	rm -rf $(foreach size,$(SIZES),$(BUILD)/$(size))
