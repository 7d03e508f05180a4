# ============================================================================
# Makefile
# Build, check, synthesis and layout targets
# ============================================================================

SHELL       := /bin/bash
.SHELLFLAGS := -eu -o pipefail -c

BUILD     ?= build
JOBS      ?= 2
VERILATOR ?= verilator
SLANG     ?= slang
YOSYS     ?= yosys

RTL_F     := rtl/cvh_top.f
CHK_F     := rtl/cvh_chk.f
WAIVERS   := dv/lint/waivers.vlt
TOP       := cvh_top
BUILD_ABS := $(abspath $(BUILD))

export TMPDIR ?= /tmp

# Wall-clock and CPU time of one command, printed after it
timed = TIMEFORMAT="time $(1): %0R s, cpu %0U s user %0S s system" && time

.PHONY: all ci lint lint-size test elab formal formal-sim formal-slice formal-slice-induction formal-slice-sim formal-slice-faults formal-faults model mutants test-faults synth synth-layout gl pnr pnr-units pnr-budgets pnr-retime clean unit-build top-build top-suite check-files coverage coverage-report

all: lint test elab

# Continuous-integration run
ci:
	.ci/run

# ----------------------------------------------------------------------------
# Inputs
# ----------------------------------------------------------------------------
check-files:
	@for f in $(RTL_F) $(CHK_F) $(WAIVERS); do \
	  if [ ! -f "$$f" ]; then echo "missing file: $$f"; exit 1; fi; \
	done
	@for t in $(VERILATOR) $(SLANG) $(YOSYS); do \
	  if ! command -v "$$t" > /dev/null; then echo "missing tool: $$t"; exit 1; fi; \
	done

# ----------------------------------------------------------------------------
# Lint
# ----------------------------------------------------------------------------
# Each layout build is linted at its own sizes as well as at the release sizes

# Verilator runs its whole optimizer under --lint-only. The DFG passes only
# simplify logic and take about 40 % of the CPU time at the release sizes, so
# lint turns them off. Without them a loop that is circular at word level but
# not bit by bit is also reported as UNOPTFLAT.
LINT_OPT := -fno-dfg

comma := ,
size_words = SF_SETS=$(word 1,$(subst :, ,$(1))) $(subst $(comma), ,$(word 2,$(subst :, ,$(1))))
verilator_sizes = $(addprefix -G,$(call size_words,$(1)))
slang_sizes = $(addprefix -G ,$(call size_words,$(1)))

lint: check-files
	$(call timed,verilator release) $(VERILATOR) --lint-only -Wall $(LINT_OPT) -Irtl/include --top-module $(TOP) \
	  $(WAIVERS) -f $(RTL_F) -f $(CHK_F)
	$(call timed,slang release) $(SLANG) --top $(TOP) -Irtl/include -Werror -f $(RTL_F) -f $(CHK_F)
	@for config in $(LAYOUT_CONFIG) $(REDUCED_CONFIG); do \
	  $(MAKE) --no-print-directory lint-size SIZE=$$config || exit 1; \
	done
	@echo "lint: verilator and slang clean at the release, layout and reduced sizes"

lint-size: check-files
	$(call timed,verilator $(SIZE)) $(VERILATOR) --lint-only -Wall $(LINT_OPT) -Irtl/include --top-module $(TOP) \
	  $(WAIVERS) -f $(RTL_F) -f $(CHK_F) $(call verilator_sizes,$(SIZE))
	$(call timed,slang $(SIZE)) $(SLANG) --top $(TOP) -Irtl/include -Werror -f $(RTL_F) -f $(CHK_F) \
	  $(call slang_sizes,$(SIZE))

# ----------------------------------------------------------------------------
# Unit and top-level tests
# ----------------------------------------------------------------------------
unit-build:
	$(MAKE) -k -C dv/unit BUILD=$(BUILD_ABS)/unit JOBS=$(JOBS)

# The 256-set model is built with coverage points, and the suite run on it
# gives the RTL figures
COVER_SIZES := sf256

TOP_BUILD  ?= $(BUILD_ABS)/top
COVER_EXPR ?= 0

top-build: check-files
	$(MAKE) -C dv/top BUILD=$(TOP_BUILD) JOBS=$(JOBS) COVERAGE="$(COVER_SIZES)" COVER_EXPR=$(COVER_EXPR)

top-suite:
	python3 dv/top/run_tests.py --build $(TOP_BUILD) --jobs $(JOBS) --coverage $(COVER_SIZES)

# The top-level build and its suite form the longest chain, so they run in the
# background from the start while the unit, register and I/O bridge suites run
# in the foreground. The top suite's output is shown when it ends. A bench that
# does not build reports its tests as failed, and a suite that prints no
# summary counts as one failure. The last line is the sum.
test:
	@mkdir -p $(BUILD_ABS)/logs
	@rm -f $(BUILD_ABS)/logs/top.log $(BUILD_ABS)/logs/top.status $(BUILD_ABS)/logs/top-build.status
	@{ rc=0; \
	   TIMEFORMAT="time top-build: %0R s, cpu %0U s user %0S s system"; \
	   time $(MAKE) --no-print-directory top-build > $(BUILD_ABS)/logs/top-build.log 2>&1 || rc=$$?; \
	   grep '^time build ' $(BUILD_ABS)/logs/top-build.log || true; \
	   echo $$rc > $(BUILD_ABS)/logs/top-build.status; \
	   TIMEFORMAT="time top suite: %0R s, cpu %0U s user %0S s system"; \
	   time if [ $$rc = 0 ]; then \
	     $(MAKE) --no-print-directory top-suite || rc=$$?; \
	     echo $$rc > $(BUILD_ABS)/logs/top.status; \
	   fi; } > $(BUILD_ABS)/logs/top.log 2>&1 & \
	top_chain=$$!; \
	passed=0; failed=0; \
	for suite in unit regs iobridge top; do \
	  log=$(BUILD_ABS)/logs/$$suite.log; \
	  rc=0; \
	  if [ $$suite = unit ]; then \
	    ( TIMEFORMAT="time unit suite: %0R s, cpu %0U s user %0S s system"; \
	      time { $(MAKE) --no-print-directory unit-build > $(BUILD_ABS)/logs/unit-build.log 2>&1 \
	          || echo "unit build incomplete, see $(BUILD_ABS)/logs/unit-build.log"; \
	        grep '^time build ' $(BUILD_ABS)/logs/unit-build.log || true; \
	        dv/unit/run.sh $(BUILD_ABS)/unit dv/unit/tests.txt; } ) 2>&1 | tee $$log || rc=$$?; \
	  elif [ $$suite = iobridge ]; then \
	    ( TIMEFORMAT="time iobridge suite: %0R s, cpu %0U s user %0S s system"; \
	      time { $(MAKE) --no-print-directory -C dv/unit/iobridge BUILD=$(BUILD_ABS)/iobridge JOBS=$(JOBS) \
	          > $(BUILD_ABS)/logs/iobridge-build.log 2>&1 \
	          || echo "iobridge build incomplete, see $(BUILD_ABS)/logs/iobridge-build.log"; \
	        grep '^time build ' $(BUILD_ABS)/logs/iobridge-build.log || true; \
	        dv/unit/run.sh $(BUILD_ABS)/iobridge dv/unit/iobridge/tests.txt; } ) 2>&1 | tee $$log || rc=$$?; \
	  elif [ $$suite = regs ]; then \
	    ( TIMEFORMAT="time regs suite: %0R s, cpu %0U s user %0S s system"; \
	      time $(MAKE) --no-print-directory -C dv/unit/regs BUILD=$(BUILD_ABS)/regs JOBS=$(JOBS) test ) \
	      2>&1 | tee $$log || rc=$$?; \
	  else \
	    wait $$top_chain || true; \
	    cat $$log 2> /dev/null || true; \
	    rc=$$(cat $(BUILD_ABS)/logs/top.status 2> /dev/null || echo 1); \
	  fi; \
	  line=$$(grep -E '^[0-9]+ passed, [0-9]+ failed$$' $$log | tail -n 1 || true); \
	  if [ -z "$$line" ]; then \
	    echo "FAIL $$suite suite did not run, see $(BUILD_ABS)/logs/$$suite-build.log"; \
	    failed=$$((failed + 1)); \
	  else \
	    p=$${line%% passed*}; f=$${line#*passed, }; f=$${f%% failed}; \
	    if [ $$rc -ne 0 ] && [ $$f -eq 0 ]; then \
	      echo "FAIL $$suite suite exited with status $$rc"; f=1; \
	    fi; \
	    passed=$$((passed + p)); failed=$$((failed + f)); \
	  fi; \
	done; \
	echo "$$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]

# ----------------------------------------------------------------------------
# Coverage
# ----------------------------------------------------------------------------
# The top-level part of make test in a folder of its own, with expression
# points added to the 256-set build: its builds and suite, the test plan and
# the line, branch and expression figures. coverage-report prints both again
# from the logs and data of the last run of make test.
coverage:
	@$(MAKE) --no-print-directory top-build top-suite TOP_BUILD=$(BUILD_ABS)/coverage COVER_EXPR=1

coverage-report:
	python3 dv/top/coverage.py --build $(TOP_BUILD)

# ----------------------------------------------------------------------------
# Elaboration
# ----------------------------------------------------------------------------
elab: check-files
	@mkdir -p $(BUILD_ABS)/elab
	$(call timed,yosys elab) $(YOSYS) -q -l $(BUILD_ABS)/elab/elab.log -s syn/elab.ys
	@echo "elab: cvh_top and cvh_slice (SF_SETS=256) clean"

# ----------------------------------------------------------------------------
# Formal proofs
# ----------------------------------------------------------------------------
# Each .sby file runs its own tasks, and any status other than PASS (FAIL,
# UNKNOWN, TIMEOUT or ERROR) fails the target. The slice proof is too slow for
# CI and runs from formal-slice. sby can hang after a task time-out with a
# defunct solver child, so each .sby run has a wall-clock limit of its own,
# and a run stopped there fails.
SBY         ?= sby
SBY_LIMIT   ?= 1800
SIM_LIMIT   ?= 1800
SLICE_SBY   := cvh_slice.sby
FORMAL_SBY  := $(filter-out $(SLICE_SBY),$(notdir $(wildcard dv/formal/*.sby)))
PROP_SIM    := rtl/common/cvh_fifo.v rtl/common/cvh_rr_arb.v rtl/slice/cvh_ingress_retry.v \
               dv/formal/cvh_fifo_prop.sv dv/formal/cvh_rr_arb_prop.sv \
               dv/formal/cvh_ingress_retry_prop.sv dv/formal/cvh_prop_sim.sv
SF_SIM      := rtl/common/cvh_secded_enc.v rtl/common/cvh_secded_dec.v rtl/common/cvh_inject.v \
               rtl/common/cvh_ram_1rw.v $(wildcard rtl/slice/cvh_sf*.v) \
               dv/formal/cvh_sf_prop.sv dv/formal/cvh_sf_sim.sv
MEM_RD_SIM  := rtl/common/cvh_rr_arb.v rtl/slice/cvh_mem_rd.v rtl/chk/cvh_mem_rd_env_chk.sv \
               dv/formal/cvh_mem_rd_prop.sv dv/formal/cvh_mem_rd_sim.sv
TRACKER_SIM := rtl/common/cvh_rr_arb.v rtl/common/cvh_ram_1r1w.v rtl/slice/cvh_tracker_flow.v \
               rtl/slice/cvh_tracker_timer.v rtl/slice/cvh_tracker_ack.v rtl/slice/cvh_tracker_entry.v \
               rtl/slice/cvh_tracker.v dv/formal/cvh_tracker_prop.sv dv/formal/cvh_tracker_sim.sv

define run_sby
  name=$${job%.sby}; log=$(BUILD_ABS)/formal/$${name}$(2).log; \
  rc=0; TIMEFORMAT="time $${name}$(2): %0R s, cpu %0U s user %0S s system"; \
  { time { ( cd dv/formal && timeout --kill-after=30 $(SBY_LIMIT) $(SBY) -f -j $(JOBS) --prefix $(BUILD_ABS)/formal/$$name $$job $(1) ) \
    > $$log 2>&1 || rc=$$?; }; } 2> $$log.time; \
  grep -E 'DONE \(' $$log | sed -E 's|^SBY +[0-9:]+ +\[.*/||; s|\]||' || true; \
  cat $$log.time; \
  if [ $$rc -ne 0 ]; then echo "FAIL $${name}$(2), see $$log"; failed=$$((failed + 1)); fi
endef

formal: formal-sim
	@command -v $(SBY) > /dev/null || { echo "missing tool: $(SBY)"; exit 1; }
	@mkdir -p $(BUILD_ABS)/formal
	@failed=0; \
	for job in $(FORMAL_SBY); do \
	  $(call run_sby,,); \
	done; \
	[ $$failed -eq 0 ] && echo "formal: every proof and cover passed"

# The unit wrappers in random Verilator runs that keep their assumptions,
# each built from its own sources into a folder of its own. Loops are unrolled
# only up to four passes, which halves the snoop-filter build. Its run stays
# at the default -Os, because at -O0 it takes a hundred times longer. A run
# passes when it exits with status 0 and prints PASS within SIM_LIMIT seconds.
define run_prop_sim
  dir=$(BUILD_ABS)/formal/$(1); mkdir -p $$dir; rc=0; \
  TIMEFORMAT="time formal-sim $(2) build: %0R s, cpu %0U s user %0S s system"; \
  time $(VERILATOR) --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -Irtl/include \
    -Idv/formal --top-module $(2) --Mdir $$dir -o V$(2) -j $(JOBS) --unroll-count 4 \
    $(3) > $$dir/build.log 2>&1 || rc=$$?; \
  if [ $$rc -ne 0 ]; then \
    tail -20 $$dir/build.log; echo "FAIL formal-sim $(2) build"; failed=$$((failed + 1)); \
  else \
    TIMEFORMAT="time formal-sim $(2) run: %0R s, cpu %0U s user %0S s system"; \
    time timeout --kill-after=30 $(SIM_LIMIT) $$dir/V$(2) > $$dir/run.log 2>&1 || rc=$$?; \
    grep -v '^- ' $$dir/run.log || true; \
    if [ $$rc -ne 0 ] || ! grep -q '^PASS' $$dir/run.log; then \
      echo "FAIL formal-sim $(2), exit $$rc"; failed=$$((failed + 1)); fi; \
  fi
endef

formal-sim:
	@failed=0; \
	$(call run_prop_sim,sim,cvh_prop_sim,$(PROP_SIM)); \
	$(call run_prop_sim,sf_sim,cvh_sf_sim,$(SF_SIM)); \
	$(call run_prop_sim,mem_rd_sim,cvh_mem_rd_sim,$(MEM_RD_SIM)); \
	$(call run_prop_sim,tracker_sim,cvh_tracker_sim,$(TRACKER_SIM)); \
	$(call run_prop_sim,tracker_wide_sim,cvh_tracker_sim,-GTRACKERS=4 -GACKS=2 -GLINE_BUFS=2 $(TRACKER_SIM)); \
	[ $$failed -eq 0 ]

# Slice hazard and ownership: a bounded proof and its covers (outside CI)
formal-slice:
	@command -v $(SBY) > /dev/null || { echo "missing tool: $(SBY)"; exit 1; }
	@mkdir -p $(BUILD_ABS)/formal
	@failed=0; job=$(SLICE_SBY); \
	for task in bmc cover; do \
	  $(call run_sby,$$task,_$$task); \
	done; \
	[ $$failed -eq 0 ] && echo "formal-slice: bounded proof and covers passed"

# The two k-induction attempts of the slice proof, both open (outside CI)
formal-slice-induction:
	@command -v $(SBY) > /dev/null || { echo "missing tool: $(SBY)"; exit 1; }
	@mkdir -p $(BUILD_ABS)/formal
	@failed=0; job=$(SLICE_SBY); \
	for task in prove prove_inv; do \
	  $(call run_sby,$$task,_$$task); \
	done; \
	[ $$failed -eq 0 ] && echo "formal-slice-induction: both attempts closed"

# The slice wrapper in a random Verilator run with the slice's checkers
SLICE_CHK  := $(addprefix rtl/chk/cvh_,$(addsuffix _chk.sv,fifo rr_arb mem mem_rd victim_recall \
              victim dsend sf sf_store ingress tracker snoop recover egress slice homeop owner))

formal-slice-sim:
	@mkdir -p $(BUILD_ABS)/formal/slice_sim
	$(VERILATOR) --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -Irtl/include \
	  --top-module cvh_slice_sim --Mdir $(BUILD_ABS)/formal/slice_sim -o Vcvh_slice_sim -j $(JOBS) \
	  $(filter-out rtl/slice/cvh_err.v,$(wildcard rtl/common/*.v rtl/slice/*.v)) $(SLICE_CHK) \
	  dv/formal/cvh_slice_prop.sv dv/formal/cvh_slice_sim.sv > $(BUILD_ABS)/formal/slice_sim/build.log 2>&1 \
	  || { tail -20 $(BUILD_ABS)/formal/slice_sim/build.log; echo "FAIL formal-slice-sim build"; exit 1; }
	$(BUILD_ABS)/formal/slice_sim/Vcvh_slice_sim 2>&1 | tee $(BUILD_ABS)/formal/slice_sim/run.log | grep -v '^- '
	@grep -q '^PASS' $(BUILD_ABS)/formal/slice_sim/run.log || { echo "FAIL formal-slice-sim"; exit 1; }

# Slice properties against their broken copies (outside CI)
formal-slice-faults:
	python3 dv/formal/run_slice_faults.py --build $(BUILD_ABS)/formal/faults

# Unit proofs against the broken copies of dv/formal/unit_faults.tsv (outside CI)
formal-faults:
	python3 dv/formal/run_unit_faults.py --build $(BUILD_ABS)/formal/unit_faults

# ----------------------------------------------------------------------------
# Protocol models and mutants
# ----------------------------------------------------------------------------
model:
	$(MAKE) -C model

mutants: check-files
	JOBS=$(JOBS) dv/mutants/run.sh $(BUILD_ABS)/mutants

test-faults: ; python3 dv/top/run_test_faults.py --build $(BUILD_ABS)/test_faults --jobs $(JOBS)

# ----------------------------------------------------------------------------
# Synthesis and gate level
# ----------------------------------------------------------------------------
# The 8,192-set slice, the 256-set slice, the top level timed whole with eight
# 8,192-set slices, and the report by unit at 256 sets. The report leaves out
# the port budgets, which are derived at the layout configuration only.
synth: check-files
	BUDGETS=0 syn/run_synth.sh $(BUILD_ABS)/syn

# Reduced sizes only, with the report by unit at the layout configuration
LAYOUT_CONFIG  := 256:TRACKERS=16,VICTIMS=16,MEM_READS=12
REDUCED_CONFIG := 256:TRACKERS=8,VICTIMS=16,MEM_READS=8

synth-layout: check-files
	GLUE=0 UNITS=$(LAYOUT_CONFIG) syn/run_synth.sh $(BUILD_ABS)/syn-layout \
	  $(LAYOUT_CONFIG) $(REDUCED_CONFIG)

# The layout-configuration slice netlist of synth-layout, mapped again when
# the RTL or the mapping script is newer
GL_NETLIST := $(BUILD_ABS)/syn-layout/sets_256_TRACKERS-16_VICTIMS-16_MEM_READS-12/cvh_slice.v
GL_INPUTS  := $(wildcard rtl/*.f rtl/*/*.v rtl/include/*.vh) syn/synth.tcl syn/run_synth.sh

$(GL_NETLIST): $(GL_INPUTS)
	GLUE=0 BY_UNIT=0 syn/run_synth.sh $(BUILD_ABS)/syn-layout $(LAYOUT_CONFIG)

gl: check-files $(GL_NETLIST)
	JOBS=$(JOBS) dv/gl/run_gl.sh $(BUILD_ABS)/gl $(GL_NETLIST)

# ----------------------------------------------------------------------------
# Layout unit by unit
# ----------------------------------------------------------------------------
# OpenROAD-flow-scripts at $(FLOW_HOME) on ASAP7, one unit at a time at the
# layout configuration, in the order of PNR_ALL_UNITS, into build/pnr/<unit>:
# the units of cvh_slice, then the top-level units beside the slices. UNITS=...
# names some of them; NUM_CORES comes from the environment, and config.mk caps
# it for cvh_sf_store, whose detailed route is large. Every unit runs even
# when one fails, then the report script judges them all, and without UNITS
# also every block of cvh_top, failing a block that has no layout unit.
# cvh_mem has too many ports for one die and runs as its three sub-units,
# which UNITS=cvh_mem also names.
PNR_MEM_UNITS := cvh_mem_rd cvh_mem_wr cvh_mem_flt
PNR_ALL_UNITS := cvh_tracker cvh_sf_store cvh_ingress cvh_sf cvh_victim \
                 cvh_mem_rd cvh_homeop cvh_databuf cvh_mem_wr cvh_dsend \
                 cvh_io_in cvh_hop_snpbuf cvh_snoop cvh_mem_flt cvh_hop_payload \
                 cvh_recover cvh_egress cvh_err cvh_regs
PNR_UNITS     := $(or $(patsubst cvh_mem,$(PNR_MEM_UNITS),$(UNITS)),$(PNR_ALL_UNITS))
PNR_UNKNOWN   := $(filter-out $(PNR_ALL_UNITS),$(PNR_UNITS))
PNR_WHOLE     := $(if $(UNITS),,--whole)
PNR_DIR       := $(BUILD_ABS)/pnr

# Inputs of a unit's layout. The flow's steps do not depend on the include
# files, config.mk or the Tcl scripts, so every unit starts from an empty
# folder with the hashes of its inputs in inputs.sha1, and report.py fails a
# unit whose inputs changed since, or whose hashes name other files. The
# budget table is left out, because make pnr-retime times a routed unit
# again after a change of it.
PNR_INPUTS    := $(sort $(wildcard rtl/common/*.v)) \
                 $(filter-out %/cvh_slice.v,$(sort $(wildcard rtl/slice/*.v))) \
                 $(sort $(wildcard rtl/top/*.v)) \
                 $(sort $(wildcard rtl/include/*.vh)) \
                 $(addprefix syn/pnr/,config.mk cvh_unit.sdc hold_repair.tcl unit_checks.tcl \
                   cvh_sf_store_macros.tcl)
PNR_REPORT    = CVH_PNR_INPUTS="$(PNR_INPUTS)" python3 syn/pnr/report.py

# Port budgets of the layout units, from the slice synthesized by unit
pnr-budgets: check-files
	SLICES=0 GLUE=0 UNITS=$(LAYOUT_CONFIG) syn/run_synth.sh $(BUILD_ABS)/syn-budgets
	cp $(BUILD_ABS)/syn-budgets/by_unit/budgets.sdc syn/pnr/budgets.sdc

# The flow of one unit, and the routed unit timed with the current budget
# table (syn/pnr/retime.tcl)
PNR_FLOW = $(MAKE) --no-print-directory -f $$FLOW_HOME/Makefile \
  DESIGN_CONFIG=$(abspath syn/pnr/config.mk) UNIT=$$unit WORK_HOME=$(PNR_DIR)/$$unit
PNR_RETIME = $(PNR_FLOW) run RUN_SCRIPT=$(abspath syn/pnr/retime.tcl) \
  RUN_LOG_NAME_STEM=6_retime > $(PNR_DIR)/$$unit.retime.log 2>&1 \
  || { echo "pnr: $$unit retime failed, see $(PNR_DIR)/$$unit.retime.log"; status=1; }

pnr-units:
	@if [ -n "$(PNR_UNKNOWN)" ]; then \
	  echo "error: not a layout unit: $(PNR_UNKNOWN)"; exit 1; fi

pnr: pnr-units
	@if [ -z "$${FLOW_HOME:-}" ] || [ ! -f "$$FLOW_HOME/Makefile" ]; then \
	  echo "error: FLOW_HOME does not hold OpenROAD-flow-scripts"; exit 1; fi
	@mkdir -p $(PNR_DIR)
	@status=0; for unit in $(PNR_UNITS); do \
	  echo "pnr: $$unit (NUM_CORES=$${NUM_CORES:-all}, capped by config.mk), log $(PNR_DIR)/$$unit.log"; \
	  start=$$(date +%s); \
	  rm -rf $(PNR_DIR)/$$unit; mkdir -p $(PNR_DIR)/$$unit; \
	  $(PNR_REPORT) --stamp $(PNR_DIR)/$$unit/inputs.sha1 || exit 1; \
	  if $(PNR_FLOW) > $(PNR_DIR)/$$unit.log 2>&1; then \
	    $(PNR_RETIME); \
	  else \
	    echo "pnr: $$unit flow failed, see $(PNR_DIR)/$$unit.log"; status=1; fi; \
	  echo "pnr: $$unit took $$(( $$(date +%s) - start )) s"; \
	done; \
	$(PNR_REPORT) $(PNR_WHOLE) $(PNR_DIR) $(PNR_UNITS) || status=1; \
	exit $$status

# Routed units timed again after a change of the budget table alone. A unit
# whose RTL or floorplan changed needs make pnr instead.
pnr-retime: pnr-units
	@status=0; for unit in $(PNR_UNITS); do \
	  $(PNR_RETIME); \
	done; \
	$(PNR_REPORT) $(PNR_WHOLE) $(PNR_DIR) $(PNR_UNITS) || status=1; \
	exit $$status

clean:
	rm -rf $(BUILD)
