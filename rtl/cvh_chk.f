// ============================================================================
// cvh_chk.f
// Bound assertion checkers of the home node
// ============================================================================
+incdir+rtl/include

rtl/chk/cvh_fifo_chk.sv
rtl/chk/cvh_rr_arb_chk.sv
rtl/chk/cvh_mem_chk.sv
rtl/chk/cvh_mem_rd_chk.sv
rtl/chk/cvh_mem_rd_env_chk.sv
rtl/chk/cvh_mem_rd_hit_chk.sv
rtl/chk/cvh_mem_axi_rd_chk.sv
rtl/chk/cvh_victim_recall_chk.sv
rtl/chk/cvh_victim_recall_hit_chk.sv
rtl/chk/cvh_victim_chk.sv
rtl/chk/cvh_dsend_chk.sv
rtl/chk/cvh_sf_chk.sv
rtl/chk/cvh_sf_store_chk.sv
rtl/chk/cvh_ingress_chk.sv
rtl/chk/cvh_tracker_chk.sv
rtl/chk/cvh_snoop_chk.sv
rtl/chk/cvh_recover_chk.sv
rtl/chk/cvh_egress_chk.sv
rtl/chk/cvh_slice_chk.sv
rtl/chk/cvh_homeop_chk.sv
rtl/chk/cvh_regs_chk.sv
rtl/chk/cvh_iobridge_rd_chk.sv
rtl/chk/cvh_iobridge_wr_chk.sv
rtl/chk/cvh_iobridge_chk.sv
rtl/chk/cvh_owner_chk.sv
rtl/chk/cvh_tracker_env_chk.sv
