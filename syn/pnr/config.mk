# ============================================================================
# config.mk
# Layout flow settings for one slice unit
# ============================================================================

CVH_PNR_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
CVH_ROOT    := $(abspath $(CVH_PNR_DIR)/../..)

ifeq ($(UNIT),)
  $(error UNIT is not set, for example UNIT=cvh_tracker)
endif

# ----------------------------------------------------------------------------
# Units
# ----------------------------------------------------------------------------
# Each unit is synthesized with the parameters that cvh_slice passes it at
# the layout configuration (256 sets, 16 trackers, line buffers and victim
# entries, 12 reads, 16 acknowledgement slots in the slice). cvh_mem has too
# many ports for one die and is laid out as the three sub-units, with the
# parameters that cvh_mem passes them.
UNIT_PARAMS_cvh_ingress     := TRACKERS 16
UNIT_PARAMS_cvh_tracker     := TRACKERS 16 VICTIMS 16 SF_SETS 256 ACKS 16 LINE_BUFS 16
UNIT_PARAMS_cvh_sf          := SF_SETS 256 TRACKERS 16
UNIT_PARAMS_cvh_sf_store    := SF_SETS 256
UNIT_PARAMS_cvh_recover     := SF_SETS 256 TRACKERS 16 VICTIMS 16 ACKS 32
UNIT_PARAMS_cvh_snoop       := TRACKERS 16 VICTIMS 16 LINE_BUFS 16
UNIT_PARAMS_cvh_egress      := TRACKERS 16 VICTIMS 16
UNIT_PARAMS_cvh_dsend       := TRACKERS 16 LINE_BUFS 16
UNIT_PARAMS_cvh_mem_rd      := MEM_READS 12 TRACKERS 16 LINE_BUFS 16 SF_SETS 256
UNIT_PARAMS_cvh_mem_wr      := VICTIMS 16
UNIT_PARAMS_cvh_mem_flt     := LINES 8
UNIT_PARAMS_cvh_victim      := VICTIMS 16 TRACKERS 16
UNIT_PARAMS_cvh_databuf     := LINE_BUFS 16 VICTIMS 16
UNIT_PARAMS_cvh_io_in       :=
UNIT_PARAMS_cvh_hop_payload := TRACKERS 16
UNIT_PARAMS_cvh_hop_snpbuf  := TRACKERS 16
UNIT_PARAMS_cvh_homeop      := TRACKERS 16 VICTIMS 16

# Units of the top level beside the slices: the error unit of each slice, and
# the register block with the sizes that cvh_top passes it at the layout
# configuration
UNIT_PARAMS_cvh_err         :=
UNIT_PARAMS_cvh_regs        := SF_SETS 256 MEM_READS 12 TRACKERS 16 VICTIMS 16
UNIT_SOURCES_cvh_regs       := $(CVH_ROOT)/rtl/top/cvh_regs.v

# Core utilization in percent of the core, macros included; units not listed
# take UNIT_UTIL_DEFAULT. cvh_sf_store holds 16 fakeram7_64x256 banks (about
# 24,900 um2 of its 28,000), which pack denser than standard cells.
# cvh_snoop (1,869 ports), cvh_recover (2,922 ports) and cvh_mem_rd (2,687
# ports) are sized by their pins (die perimeters of about 190 um, 290 um and
# 330 um). cvh_mem as one unit (4,147 ports) asked for 398.1 um at 40 %
# (PPL-0024), and at 33 % it filled 4,147 of 4,308 pin slots and did not
# finish global routing. At 40 % cvh_mem_rd would fill 2,687 of 2,928 slots,
# at 30 % it has 3,368. cvh_regs has 573 ports on about 190 um2 of cells, so
# it takes 25 % for a perimeter of about 120 um.
UNIT_UTIL_DEFAULT        := 40
UNIT_UTIL_cvh_sf_store   := 45
UNIT_UTIL_cvh_snoop      := 20
UNIT_UTIL_cvh_recover    := 4
UNIT_UTIL_cvh_mem_rd     := 30
UNIT_UTIL_cvh_regs       := 25

# Hold buffers allowed in timing repair, in percent of the unit's instances;
# other units keep the flow's limit of 20 %. The fakeregfile and fakeram7
# macros ask 50 ps of hold at every input pin, so each short path into them
# from a flop or from a port (minimum input delay 0 ps) is padded with
# buffers. The first cvh_hop_payload run stopped on the limit (RSZ-0060)
# after 883 buffers with -16.1 ps of hold left at its 13 fakeregfile_32x46
# macros. cvh_hop_snpbuf (7) and cvh_databuf (14) hold the same macro. The
# cvh_sf_store run stopped on the limit after 7,057 buffers with -60.3 ps of
# hold left at the write data of its fakeram7_64x256 banks.
UNIT_HOLD_BUFFERS_cvh_hop_payload := 100
UNIT_HOLD_BUFFERS_cvh_sf_store    := 100
UNIT_HOLD_BUFFERS_cvh_hop_snpbuf  := 100
UNIT_HOLD_BUFFERS_cvh_databuf     := 100

# cvh_err registers 1,231 bits of the slice's error reports straight from its
# ports. With its hold repair aiming at 20 ps it stopped on the limit after
# 2,102 buffers with -0.3 ps left.
UNIT_HOLD_BUFFERS_cvh_err         := 100

# Hold repair aims at 10 ps of slack in the units whose fakeregfile_32x46
# macros take their write data from a port through a short select, because
# detailed routing took up to 1.9 ps of the margin left by global routing
# (cvh_hop_payload -1.7 ps and cvh_hop_snpbuf -0.7 ps at BC after routing).
# With the first-beat check of snoop data, cvh_hop_snpbuf left +10.1 ps
# after global routing and -0.3 ps after detailed routing, so it aims at
# 20 ps.
UNIT_HOLD_MARGIN_cvh_hop_payload  := 10
UNIT_HOLD_MARGIN_cvh_hop_snpbuf   := 20
UNIT_HOLD_MARGIN_cvh_databuf      := 10

# cvh_snoop holds no macro, but its run after the first-beat check of snoop
# data ended at -0.4 ps of hold at BC after detailed routing, with +2.9 ps at
# WC, so its repair aims at the same margin.
UNIT_HOLD_MARGIN_cvh_snoop        := 10

# cvh_victim takes its ports vic_snp_rd_vic and res_recall_presence into its
# fakeregfile_32x46 macros through short paths. With no margin it ended at
# -10.3 ps of hold at BC after detailed routing, and with 10 ps at -3.1 ps
# (+10.2 ps after global routing), so it aims at 20 ps like cvh_hop_snpbuf.
# The macro inputs stay unregistered. The snoop sender reads the recall line
# and targets in the cycle after it drives vic_snp_rd_vic, so a register on
# the read address would add a cycle to every SnpRecall. A registered write
# would land on the edge at which the sender may first read the new entry.
UNIT_HOLD_MARGIN_cvh_victim       := 20

# cvh_sf_store with the banks in blocks of two by two routed with no DRC
# violation and met setup at both corners, but ended at -8.0 ps of hold at BC
# (total -519.5 ps) from the write-queue data flops into the bank write data,
# with its repair aiming at 0 ps, so it aims at 20 ps.
UNIT_HOLD_MARGIN_cvh_sf_store     := 20

# Setup repair aims at a margin in the units whose slack fell below zero in
# detailed routing after it met at global routing. cvh_victim left +0.8 ps
# after global routing and -9.9 ps at WC after detailed routing, on the path
# from hold_la to hold_hit through the unit, so its repair aims at 30 ps.
UNIT_SETUP_MARGIN_cvh_victim      := 30

# cvh_tracker met setup and hold after global routing (+1.1 ps and +2.2 ps)
# and ended at -8.5 ps of setup at WC, on the path from dfirst_src to
# dfirst_taken through the unit, and at -9.2 ps of hold at BC, from alloc_trk
# into the write address of a fakeregfile_32x46 macro, after detailed
# routing. Its repair aims at the margins of cvh_victim.
UNIT_SETUP_MARGIN_cvh_tracker     := 30
UNIT_HOLD_MARGIN_cvh_tracker      := 20

# cvh_err ended at -3.0 ps of hold at WC and -2.6 ps at BC after detailed
# routing with its repair aiming at 0 ps, so it aims at 20 ps.
UNIT_HOLD_MARGIN_cvh_err          := 20

# cvh_sf ended at -17.5 ps and -20.7 ps of setup at WC after detailed routing,
# on the path from queue_count to rcv_row_done through the unit, which routing
# made 167 ps and 188 ps longer than its delay in the slice by unit. Its
# repair aims at 50 ps, and the queue count now only selects a bank's room.
UNIT_SETUP_MARGIN_cvh_sf          := 50

# Macro placement by hand; other units leave it to the flow's macro placer.
# The fakeram7_64x256 has every pin on one short edge. In the third
# cvh_sf_store run the macro placer turned the pin edges of two macro columns
# to each other across the 4 um of their halos, in two channels (x 37 um to
# 41 um and 177 um to 181 um). Global routing stopped with 1,547 overflows,
# 1,013 of them on M6, the one horizontal layer left over the macros, and
# 1,286 of them lay within 7 um of those two channels. Placed by hand, the
# banks stand in blocks of two by two whose pin edges face one channel each.
UNIT_MACROS_cvh_sf_store := $(CVH_PNR_DIR)/cvh_sf_store_macros.tcl

# Flow threads. The detailed route of cvh_sf_store took 23.4 GB with five
# threads, and with eight it passed 24.4 GB and was stopped by the kernel for
# lack of memory, on a machine of 24 GB. Its threads are capped at four, so
# that plain make pnr runs it on such a machine. Other units take NUM_CORES
# from the environment, or else every core (the flow's default).
UNIT_THREADS_cvh_sf_store := 4
ifneq ($(UNIT_THREADS_$(UNIT)),)
  NUM_CORES := $(shell n='$(NUM_CORES)'; [ -n "$$n" ] || n=$$(nproc); \
                 [ "$$n" -le $(UNIT_THREADS_$(UNIT)) ] || n=$(UNIT_THREADS_$(UNIT)); echo $$n)
  export NUM_CORES
endif

ifeq ($(origin UNIT_PARAMS_$(UNIT)),undefined)
  $(error unknown UNIT $(UNIT): not a unit of cvh_slice)
endif

export PLATFORM           = asap7
export DESIGN_NAME        = $(UNIT)
export DESIGN_NICKNAME    = $(UNIT)

# ----------------------------------------------------------------------------
# Sources
# ----------------------------------------------------------------------------
export VERILOG_FILES      = $(sort $(wildcard $(CVH_ROOT)/rtl/common/*.v)) \
                            $(filter-out %/cvh_slice.v,$(sort $(wildcard $(CVH_ROOT)/rtl/slice/*.v))) \
                            $(UNIT_SOURCES_$(UNIT))
export VERILOG_INCLUDE_DIRS = $(CVH_ROOT)/rtl/include
export VERILOG_DEFINES    = -D CVH_ASAP7
export VERILOG_TOP_PARAMS = $(UNIT_PARAMS_$(UNIT))
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc
export ADDER_MAP_FILE     =

export SDC_FILE           = $(CVH_PNR_DIR)/cvh_unit.sdc
export CVH_UNIT_BUDGETS   = $(CVH_PNR_DIR)/budgets.sdc

# ----------------------------------------------------------------------------
# RAM macros: the wrappers map arrays over 4,096 bits to these under CVH_ASAP7
# ----------------------------------------------------------------------------
CVH_MACROS = fakeram7_64x21 fakeram7_64x25 fakeram7_64x28 fakeram7_64x256 \
             fakeram7_128x64 fakeram7_256x32 fakeram7_256x34 fakeram7_256x256 \
             fakeram7_2048x39 fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64
export ADDITIONAL_LEFS    = $(foreach m,$(CVH_MACROS),$(FLOW_HOME)/platforms/asap7/lef/$(m).lef)
export ADDITIONAL_LIBS    = $(foreach m,$(CVH_MACROS),$(FLOW_HOME)/platforms/asap7/lib/NLDM/$(m).lib)
export GDS_ALLOW_EMPTY    = fake.*
export MACRO_PLACE_HALO   = 2 2
ifneq ($(UNIT_MACROS_$(UNIT)),)
  export MACRO_PLACEMENT_TCL = $(UNIT_MACROS_$(UNIT))
endif

# ----------------------------------------------------------------------------
# Corners: timing at the slow (WC) and fast (BC) corner
# ----------------------------------------------------------------------------
export CORNER             = WC
export CORNERS            = WC BC
export WC_LIB_FILES       = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES       = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# ----------------------------------------------------------------------------
# Floorplan and placement
# ----------------------------------------------------------------------------
export CORE_UTILIZATION   = $(or $(UNIT_UTIL_$(UNIT)),$(UNIT_UTIL_DEFAULT))
export CORE_ASPECT_RATIO  = 1
export CORE_MARGIN        = 2
export PLACE_DENSITY      = $(or $(UNIT_DENSITY_$(UNIT)),0.60)

# ----------------------------------------------------------------------------
# Timing repair
# ----------------------------------------------------------------------------
export CVH_HOLD_BUFFER_PERCENT = $(UNIT_HOLD_BUFFERS_$(UNIT))
export PRE_CTS_TCL             = $(CVH_PNR_DIR)/hold_repair.tcl
export PRE_GLOBAL_ROUTE_TCL    = $(CVH_PNR_DIR)/hold_repair.tcl
export HOLD_SLACK_MARGIN       = $(or $(UNIT_HOLD_MARGIN_$(UNIT)),0)
export SETUP_SLACK_MARGIN      = $(or $(UNIT_SETUP_MARGIN_$(UNIT)),0)

# ----------------------------------------------------------------------------
# Reports
# ----------------------------------------------------------------------------
# Worst slack at WC and BC and unrouted nets into reports/.../6_unit_checks.rpt
export POST_FINAL_REPORT_TCL = $(CVH_PNR_DIR)/unit_checks.tcl

# No IR-drop analysis in the final report, which is no criterion here
export PWR_NETS_VOLTAGES  =
export GND_NETS_VOLTAGES  =
