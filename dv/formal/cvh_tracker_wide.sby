# ============================================================================
# cvh_tracker_wide.sby
# Tracker proofs and covers at four trackers
# ============================================================================
[tasks]
prove : default
pdr
cover : default
bmc

[options]
prove: mode prove
prove: depth 3
pdr: mode prove
cover: mode cover
cover: depth 11
bmc: mode bmc
bmc: depth 16

[engines]
prove: smtbmc bitwuzla
pdr: abc pdr
cover: smtbmc yices
bmc: smtbmc bitwuzla

[script]
read_slang -D FORMAL -I . --top cvh_tracker_prop -G TRACKERS=4 -G ACKS=2 -G LINE_BUFS=2 cvh_rr_arb.v cvh_ram_1r1w.v cvh_tracker_flow.v cvh_tracker_timer.v cvh_tracker_ack.v cvh_tracker_entry.v cvh_tracker.v cvh_tracker_prop.sv
prep -top cvh_tracker_prop
cutpoint w:u_tracker.u_timer.timeout_* w:u_tracker.u_timer.report_due w:u_tracker.u_lb_timer.timeout_* w:u_tracker.u_lb_timer.report_due
cutpoint w:u_tracker.class_reg w:u_tracker.opcode_reg w:u_tracker.txn_reg w:u_tracker.new_opcode_reg w:u_tracker.new_la_reg w:u_tracker.new_src_reg w:u_tracker.rep_opcode_reg w:u_tracker.rep_la_reg w:u_tracker.rep_src_reg w:u_tracker.rel_class_reg w:u_tracker.rel_src_reg w:u_tracker.rel_txn_reg w:u_tracker.u_flow.dirty_reg
opt -fast
techmap t:$shiftx t:$bmux t:$demux
setundef -anyseq
opt -fast

[files]
../../rtl/include/cvh_defs.vh
../../rtl/include/cvh_regs.vh
../../rtl/common/cvh_rr_arb.v
../../rtl/common/cvh_ram_1r1w.v
../../rtl/slice/cvh_tracker_flow.v
../../rtl/slice/cvh_tracker_timer.v
../../rtl/slice/cvh_tracker_ack.v
../../rtl/slice/cvh_tracker_entry.v
../../rtl/slice/cvh_tracker.v
cvh_tracker_prop.sv
