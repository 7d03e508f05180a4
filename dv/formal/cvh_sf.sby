# ============================================================================
# cvh_sf.sby
# Snoop-filter unique owner and row proof, 4 sets
# ============================================================================
[tasks]
control : default proof
store : default proof
stage : default proof
drain : default proof
lookup : default proof
write : default proof
cover : default
bmc_deep : bounded
pdr

[options]
~pdr: timeout 900
pdr: timeout 4500
proof: mode prove
proof: depth 1
pdr: mode prove
cover: mode cover
cover: depth 20
cover: skip 14
cover: vcd off
bounded: mode bmc
bmc_deep: depth 18

[engines]
proof: smtbmc yices
bounded: smtbmc --nopresat yices
cover: smtbmc --nopresat yices
pdr: abc pdr

[script]
~cover: read_slang -I . -G SF_SETS=4 -G TRACKERS=2 -G USED_CORES=2 -G USED_SETS=2 -G USED_TAG_W=4 --top cvh_sf_prop cvh_secded_enc.v cvh_inject.v cvh_ram_1rw.v cvh_sf_dec_cut.sv cvh_sf_err_tally.v cvh_sf_scrub.v cvh_sf_lookup.v cvh_sf_xform.v cvh_sf_init.v cvh_sf.v cvh_sf_wqueue.v cvh_sf_bank.v cvh_sf_store.v cvh_sf_prop.sv
cover: read_slang -D SF_COVER_QUIET -I . -G SF_SETS=4 -G TRACKERS=2 -G USED_CORES=2 -G USED_SETS=2 -G USED_TAG_W=4 --top cvh_sf_prop cvh_secded_enc.v cvh_inject.v cvh_ram_1rw.v cvh_sf_dec_cut.sv cvh_sf_err_tally.v cvh_sf_scrub.v cvh_sf_lookup.v cvh_sf_xform.v cvh_sf_init.v cvh_sf.v cvh_sf_wqueue.v cvh_sf_bank.v cvh_sf_store.v cvh_sf_prop.sv
hierarchy -top cvh_sf_prop
proc
flatten
opt_clean
setundef -undriven -anyseq
memory_map
opt_clean
# A proof task proves its own group of assertions by k-induction. It assumes
# the groups of lower rank in the same cycle and every other group in the
# cycle before, so the first cycle in which any group failed would contradict
# the task of the lowest rank failing there. Ranks: control and store 0,
# stage 1, drain and lookup 2, write 3.
proof: select -set control cvh_sf_prop/*a_one_pass_per_set cvh_sf_prop/*a_slot_age cvh_sf_prop/*a_bank_queued cvh_sf_prop/*a_bank_budget cvh_sf_prop/*a_p2_slot cvh_sf_prop/*a_pass_after_init cvh_sf_prop/*a_queue_after_init cvh_sf_prop/*a_stage_used cvh_sf_prop/*a_res_ack_comp cvh_sf_prop/*a_res_fwd_fallback
proof: select -set store cvh_sf_prop/*a_slot_row cvh_sf_prop/*a_bank_row cvh_sf_prop/*a_read_row
proof: select -set stage cvh_sf_prop/*a_p2_row cvh_sf_prop/*a_p3_row cvh_sf_prop/*a_p4_row cvh_sf_prop/*a_head_one
proof: select -set drain cvh_sf_prop/*a_drain_row
proof: select -set lookup cvh_sf_prop/*a_p3_hit cvh_sf_prop/*a_p3_miss cvh_sf_prop/*a_p4_hit cvh_sf_prop/*a_p4_miss
proof: select -set write cvh_sf_prop/*a_unique_owner cvh_sf_prop/*a_write_u_single cvh_sf_prop/*a_write_line_once cvh_sf_prop/*a_write_used cvh_sf_prop/*a_queue_room
control: chformal -assert -assert2assume @store @stage @drain @lookup @write
control: chformal -assume -delay 1 @store @stage @drain @lookup @write
store: chformal -assert -assert2assume @control @stage @drain @lookup @write
store: chformal -assume -delay 1 @control @stage @drain @lookup @write
stage: chformal -assert -assert2assume @control @store
stage: chformal -assert -assert2assume @drain @lookup @write
stage: chformal -assume -delay 1 @drain @lookup @write
drain: chformal -assert -assert2assume @control @store @stage
drain: chformal -assert -assert2assume @lookup @write
drain: chformal -assume -delay 1 @lookup @write
lookup: chformal -assert -assert2assume @control @store @stage
lookup: chformal -assert -assert2assume @drain @write
lookup: chformal -assume -delay 1 @drain @write
write: chformal -assert -assert2assume @control @store @stage @drain @lookup
# Guard against an empty task
control: select -assert-none @control r:FLAVOR=assert %d
store: select -assert-none @store r:FLAVOR=assert %d
stage: select -assert-none @stage r:FLAVOR=assert %d
drain: select -assert-none @drain r:FLAVOR=assert %d
lookup: select -assert-none @lookup r:FLAVOR=assert %d
write: select -assert-none @write r:FLAVOR=assert %d
proof: select -assert-min 1 r:FLAVOR=assert
pdr: select -set keep cvh_sf_prop/*a_unique_owner cvh_sf_prop/*a_write_u_single cvh_sf_prop/*a_write_line_once cvh_sf_prop/*a_one_pass_per_set cvh_sf_prop/*a_queue_room
pdr: chformal -assert -remove cvh_sf_prop/t:$check @keep %d

[files]
../../rtl/include/cvh_defs.vh
../../rtl/include/cvh_regs.vh
../../rtl/include/cvh_secded_w.vh
../../rtl/common/cvh_secded_enc.v
../../rtl/common/cvh_inject.v
../../rtl/common/cvh_ram_1rw.v
../../rtl/slice/cvh_sf_err_tally.v
../../rtl/slice/cvh_sf_scrub.v
../../rtl/slice/cvh_sf_lookup.v
../../rtl/slice/cvh_sf_xform.v
../../rtl/slice/cvh_sf_init.v
../../rtl/slice/cvh_sf.v
../../rtl/slice/cvh_sf_wqueue.v
../../rtl/slice/cvh_sf_bank.v
../../rtl/slice/cvh_sf_store.v
cvh_sf_dec_cut.sv
cvh_sf_prop.sv

