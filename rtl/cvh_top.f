// ============================================================================
// cvh_top.f
// RTL file list of the home node
// ============================================================================
+incdir+rtl/include

// ----------------------------------------------------------------------------
// Shared primitives
// ----------------------------------------------------------------------------
rtl/common/cvh_rr_arb.v
rtl/common/cvh_fifo.v
rtl/common/cvh_secded_enc.v
rtl/common/cvh_secded_dec.v
rtl/common/cvh_ram_1rw.v
rtl/common/cvh_ram_1r1w.v
rtl/common/cvh_inject.v

// ----------------------------------------------------------------------------
// Slice units
// ----------------------------------------------------------------------------
rtl/slice/cvh_databuf.v
rtl/slice/cvh_mem_flt.v
rtl/slice/cvh_mem_rd.v
rtl/slice/cvh_mem_wr.v
rtl/slice/cvh_mem.v
rtl/slice/cvh_victim_recall.v
rtl/slice/cvh_victim.v
rtl/slice/cvh_dsend.v
rtl/slice/cvh_sf_init.v
rtl/slice/cvh_sf_wqueue.v
rtl/slice/cvh_sf_err_tally.v
rtl/slice/cvh_sf_scrub.v
rtl/slice/cvh_sf_dec.v
rtl/slice/cvh_sf_bank.v
rtl/slice/cvh_sf_store.v
rtl/slice/cvh_sf_lookup.v
rtl/slice/cvh_sf_xform.v
rtl/slice/cvh_sf.v
rtl/slice/cvh_ingress_retry.v
rtl/slice/cvh_ingress.v
rtl/slice/cvh_tracker_flow.v
rtl/slice/cvh_tracker_timer.v
rtl/slice/cvh_tracker_ack.v
rtl/slice/cvh_tracker_entry.v
rtl/slice/cvh_tracker.v
rtl/slice/cvh_snoop.v
rtl/slice/cvh_recover.v
rtl/slice/cvh_egress.v
rtl/slice/cvh_atomic.v
rtl/slice/cvh_io_in.v
rtl/slice/cvh_hop_payload.v
rtl/slice/cvh_hop_snpbuf.v
rtl/slice/cvh_homeop.v
rtl/slice/cvh_slice.v

// ----------------------------------------------------------------------------
// Top level
// ----------------------------------------------------------------------------
rtl/top/cvh_iobridge_beat.v
rtl/top/cvh_iobridge_rd.v
rtl/top/cvh_iobridge_wr.v
rtl/top/cvh_iobridge.v
rtl/top/cvh_top.v

// ----------------------------------------------------------------------------
// Error records and registers
// ----------------------------------------------------------------------------
rtl/slice/cvh_err.v
rtl/top/cvh_regs.v
