// ============================================================================
// cvh_slice.v
// One home node slice
// ============================================================================
`include "cvh_defs.vh"
`include "cvh_regs.vh"

module cvh_slice #(
    parameter SF_SETS   = 8192,
    parameter MEM_READS = 48,
    // Reduced only for layout and synthesis studies
    parameter TRACKERS  = 64,
    parameter LINE_BUFS = TRACKERS,
    parameter VICTIMS   = 64
) (
    input wire                    clk,
    input wire                    rst_n,
    // Constant per instance; a port rather than a parameter, so that every
    // slice is the same module in simulation and in hierarchical synthesis
    input wire [`CVH_SLICE_W-1:0] slice_id,

    // Request channel
    input  wire                        s_req_valid,
    output wire                        s_req_ready,
    input  wire [   `CVH_REQ_OP_W-1:0] s_req_opcode,
    input  wire [       `CVH_PA_W-1:0] s_req_addr,
    input  wire [     `CVH_CORE_W-1:0] s_req_src,
    input  wire [      `CVH_TXN_W-1:0] s_req_txn,
    input  wire                        s_req_resv,
    input  wire [     `CVH_ATOP_W-1:0] s_req_atop,
    input  wire                        s_req_atsize,
    input  wire [                63:0] s_req_operand,
    input  wire [                63:0] s_req_compare,
    output wire [`CVH_REQ_CLASSES-1:0] s_req_crd,

    // Response channel in
    input  wire                                    s_rsp_valid,
    output wire                                    s_rsp_ready,
    input  wire [              `CVH_RSP_SLOTS-1:0] s_rsp_slot_valid,
    input  wire [`CVH_RSP_SLOTS*`CVH_RSP_OP_W-1:0] s_rsp_opcode,
    input  wire [  `CVH_RSP_SLOTS*`CVH_HTID_W-1:0] s_rsp_htid,
    input  wire [  `CVH_RSP_SLOTS*`CVH_CORE_W-1:0] s_rsp_src,
    output wire                                    s_rsp_crd,

    // Data channel in
    input  wire                      s_dat_valid,
    output wire                      s_dat_ready,
    input  wire [`CVH_SDAT_OP_W-1:0] s_dat_opcode,
    input  wire [   `CVH_HTID_W-1:0] s_dat_htid,
    input  wire [   `CVH_CORE_W-1:0] s_dat_src,
    input  wire [     `CVH_PA_W-1:0] s_dat_addr,
    input  wire                      s_dat_dirty,
    input  wire                      s_dat_beat,
    input  wire [   `CVH_DATA_W-1:0] s_dat_data,
    input  wire                      s_dat_poison,
    output wire                      s_dat_crd,

    // Snoop channel
    output wire                     m_snp_valid,
    input  wire                     m_snp_ready,
    output wire [`CVH_SNP_OP_W-1:0] m_snp_opcode,
    output wire [    `CVH_PA_W-1:0] m_snp_addr,
    output wire [   `CVH_CORES-1:0] m_snp_targets,
    output wire [  `CVH_HTID_W-1:0] m_snp_htid,
    output wire [  `CVH_CORE_W-1:0] m_snp_fwd_core,
    output wire [   `CVH_TXN_W-1:0] m_snp_fwd_txn,

    // Response channel out
    output wire                      m_rsp_valid,
    input  wire                      m_rsp_ready,
    output wire [`CVH_MRSP_OP_W-1:0] m_rsp_opcode,
    output wire [   `CVH_CORE_W-1:0] m_rsp_tgt,
    output wire [    `CVH_TXN_W-1:0] m_rsp_txn,
    output wire [   `CVH_HTID_W-1:0] m_rsp_htid,
    output wire                      m_rsp_dirty,
    output wire [  `CVH_CLASS_W-1:0] m_rsp_class,

    // Data channel out
    output wire                      m_dat_valid,
    input  wire                      m_dat_ready,
    output wire [`CVH_MDAT_OP_W-1:0] m_dat_opcode,
    output wire [   `CVH_CORE_W-1:0] m_dat_tgt,
    output wire [    `CVH_TXN_W-1:0] m_dat_txn,
    output wire [   `CVH_HTID_W-1:0] m_dat_htid,
    output wire [ `CVH_GSTATE_W-1:0] m_dat_state,
    output wire                      m_dat_beat,
    output wire [   `CVH_DATA_W-1:0] m_dat_data,
    output wire                      m_dat_poison,

    // Memory port
    output wire                     m_axi_awvalid,
    input  wire                     m_axi_awready,
    output wire [`CVH_AXI_ID_W-1:0] m_axi_awid,
    output wire [    `CVH_PA_W-1:0] m_axi_awaddr,
    output wire [              7:0] m_axi_awlen,
    output wire [              2:0] m_axi_awsize,
    output wire [              1:0] m_axi_awburst,
    output wire                     m_axi_wvalid,
    input  wire                     m_axi_wready,
    output wire [  `CVH_DATA_W-1:0] m_axi_wdata,
    output wire [  `CVH_STRB_W-1:0] m_axi_wstrb,
    output wire                     m_axi_wlast,
    output wire                     m_axi_wuser,
    input  wire                     m_axi_bvalid,
    output wire                     m_axi_bready,
    input  wire [`CVH_AXI_ID_W-1:0] m_axi_bid,
    input  wire [              1:0] m_axi_bresp,
    output wire                     m_axi_arvalid,
    input  wire                     m_axi_arready,
    output wire [`CVH_AXI_ID_W-1:0] m_axi_arid,
    output wire [    `CVH_PA_W-1:0] m_axi_araddr,
    output wire [              7:0] m_axi_arlen,
    output wire [              2:0] m_axi_arsize,
    output wire [              1:0] m_axi_arburst,
    input  wire                     m_axi_rvalid,
    output wire                     m_axi_rready,
    input  wire [`CVH_AXI_ID_W-1:0] m_axi_rid,
    input  wire [  `CVH_DATA_W-1:0] m_axi_rdata,
    input  wire [              1:0] m_axi_rresp,
    input  wire                     m_axi_rlast,

    // I/O bridge line operations
    input  wire                        io_req_valid,
    output wire                        io_req_ready,
    input  wire                        io_req_write,
    input  wire [       `CVH_LA_W-1:0] io_req_la,
    input  wire [   `CVH_IO_TAG_W-1:0] io_req_tag,
    input  wire [`CVH_LINE_STRB_W-1:0] io_req_strb,
    input  wire [     `CVH_LINE_W-1:0] io_req_data,
    output wire                        io_cpl_valid,
    input  wire                        io_cpl_ready,
    output wire [   `CVH_IO_TAG_W-1:0] io_cpl_tag,
    output wire                        io_cpl_write,
    output wire                        io_cpl_beat,
    output wire [     `CVH_DATA_W-1:0] io_cpl_data,
    output wire                        io_cpl_poison,

    // Controls from the register block. inj_arm is set only while this
    // slice is selected for injection.
    input  wire                               ctrl_scrub_en,
    input  wire [ `CVH_SCRUB_RATE_RATE_W-1:0] ctrl_scrub_rate,
    input  wire [ `CVH_MEM_RETRY_COUNT_W-1:0] ctrl_mem_retry,
    input  wire                               ctrl_timeout_en,
    input  wire [   `CVH_TIMEOUT_LIMIT_W-1:0] ctrl_timeout_limit,
    input  wire                               inj_arm,
    input  wire [`CVH_INJ_CTRL_TARGET_W-1:0]  inj_target,
    input  wire                               inj_double,
    input  wire                               inj_repeat,
    input  wire                               inj_random,
    input  wire [ `CVH_INJ_INTERVAL_N_W-1:0]  inj_interval,
    input  wire [    `CVH_INJ_POS_BIT_W-1:0]  inj_bit,
    input  wire [   `CVH_INJ_POS_WORD_W-1:0]  inj_word,
    output wire                               inj_done,

    // Error reports and status
    output wire [`CVH_ERR_SLOTS*`CVH_ERR_REP_W-1:0] err_reports,
    output wire                                     status_recovering,
    output wire                                     status_poison_all,
    output wire [                              3:0] status_flt_used
);

  localparam VIC_W = $clog2(VICTIMS);
  localparam TRK_W = $clog2(TRACKERS);
  localparam LB_W = $clog2(LINE_BUFS);
  localparam SET_W = $clog2(SF_SETS);
  localparam SF_ROW_ADDR_W = $clog2(SF_SETS / `CVH_SF_BANKS);
  localparam SF_CODE_ROW_W = `CVH_SF_ROW_W(SF_SETS);
  localparam SF_COUNT_W = `CVH_SF_BANKS * $clog2(`CVH_SF_SLOTS + 1);
  localparam LB_ROW_W = $clog2(2 * LINE_BUFS);
  localparam VD_ROW_W = $clog2(2 * VICTIMS);
  localparam ACKS = 16;
  localparam REP_SYNDROME_LSB = 13;
  localparam [`CVH_INJ_CTRL_TARGET_W-1:0] INJ_TARGET_LB = 2'd1;
  localparam [`CVH_INJ_CTRL_TARGET_W-1:0] INJ_TARGET_VD = 2'd2;

  // ==========================================================================
  // Internal signals
  // ==========================================================================

  // Initialization
  wire                                 init_done;

  // Error pulses of the units
  wire [      4*`CVH_ERR_REP_W-1:0] err_sf_reports;
  wire                                 err_lb_corr_valid;
  wire                                 err_lb_uncorr_valid;
  wire                                 err_vd_corr_valid;
  wire                                 err_vd_uncorr_valid;
  wire                                 err_ingress_proto_valid;
  wire [                          3:0] err_ingress_proto_code;
  wire                                 err_tracker_proto_valid;
  wire [                          1:0] err_tracker_proto_count;
  wire [                          3:0] err_tracker_proto_code;
  wire [                          1:0] err_snoop_proto_count;
  wire [                          3:0] err_snoop_proto_code;
  wire                                 err_victim_proto_valid;
  wire [                          3:0] err_victim_proto_code;
  wire [              `CVH_HTID_W-1:0] err_victim_proto_htid;
  wire [                          1:0] err_recall_proto_count;
  wire [              `CVH_HTID_W-1:0] err_recall_proto_htid;
  wire                                 err_timeout_valid;
  wire [              `CVH_HTID_W-1:0] err_timeout_htid;
  wire [                          5:0] err_timeout_wait;
  wire [           `CVH_ERR_REP_W-1:0] err_mem_read_report;
  wire [           `CVH_ERR_REP_W-1:0] err_mem_write_report;

  // Injection done per target
  wire                                 sf_inj_done;
  wire                                 sf_inj_arm = inj_arm && (inj_target == 2'd0);

  // Set with an uncorrectable snoop-filter entry
  wire                                 sf_recover_valid;
  wire [                    SET_W-1:0] sf_recover_set;
  wire                                 lb_inj_done;
  wire                                 vd_inj_done;

  // Snoop-filter rows
  wire                                 sf_init_active;
  wire [            SF_ROW_ADDR_W-1:0] sf_init_row;
  wire                                 sf_rd_valid;
  wire [                    SET_W-1:0] sf_rd_set;
  wire [            SF_CODE_ROW_W-1:0] sf_rd_data;
  wire                                 sf_wr_valid;
  wire [                    SET_W-1:0] sf_wr_set;
  wire [            SF_CODE_ROW_W-1:0] sf_wr_data;
  wire [               SF_COUNT_W-1:0] sf_queue_count;

  // Allocation and release
  wire                                 alloc_valid;
  wire [                    TRK_W-1:0] alloc_trk;
  wire [             `CVH_CLASS_W-1:0] alloc_class;
  wire [            `CVH_REQ_OP_W-1:0] alloc_opcode;
  wire [                `CVH_LA_W-1:0] alloc_la;
  wire [              `CVH_CORE_W-1:0] alloc_src;
  wire [               `CVH_TXN_W-1:0] alloc_txn;
  wire [                 TRACKERS-1:0] trk_free;
  wire                                 rel_valid;
  wire [                    TRK_W-1:0] rel_trk;
  wire [             `CVH_CLASS_W-1:0] rel_class;

  // Ingress messages
  wire                                 ing_msg_valid;
  wire                                 ing_msg_ready;
  wire [           `CVH_MRSP_OP_W-1:0] ing_msg_op;
  wire [              `CVH_CORE_W-1:0] ing_msg_tgt;
  wire [               `CVH_TXN_W-1:0] ing_msg_txn;
  wire [             `CVH_CLASS_W-1:0] ing_msg_class;

  // Lookup candidates and busy ways
  wire                                 new_valid;
  wire                                 new_ready;
  wire [                    TRK_W-1:0] new_trk;
  wire [            `CVH_REQ_OP_W-1:0] new_opcode;
  wire [                `CVH_LA_W-1:0] new_la;
  wire [              `CVH_CORE_W-1:0] new_src;
  wire                                 rep_valid;
  wire                                 rep_ready;
  wire [                    TRK_W-1:0] rep_trk;
  wire [            `CVH_REQ_OP_W-1:0] rep_opcode;
  wire [                `CVH_LA_W-1:0] rep_la;
  wire [              `CVH_CORE_W-1:0] rep_src;
  wire [                    SET_W-1:0] bw_set;
  wire [                         11:0] bw_ways;

  // Recall hazards and entries
  wire [                `CVH_LA_W-4:0] rc_query_line;
  wire                                 rc_query_hit;
  wire [                    VIC_W-1:0] rc_query_vic;
  wire                                 rc_alloc_hit;
  wire [                    VIC_W-1:0] rc_alloc_vic;
  wire                                 rc_entry_ok;
  wire                                 recall_take;
  wire [                  VICTIMS-1:0] vic_recalling;
  wire [                  VICTIMS-1:0] vic_collecting;
  wire [                  VICTIMS-1:0] vic_snp_req;
  wire [                    VIC_W-1:0] vic_snp_rd_vic;
  wire [                `CVH_LA_W-1:0] vic_snp_rd_la;
  wire [               `CVH_CORES-1:0] vic_snp_rd_targets;
  wire                                 vic_snp_sent_valid;
  wire [                    VIC_W-1:0] vic_snp_sent_vic;
  wire [           `CVH_RSP_SLOTS-1:0] vic_rsp_valid;
  wire [     `CVH_RSP_SLOTS*VIC_W-1:0] vic_rsp_vic;

  // Lookup result
  wire                                 res_valid;
  wire [                    TRK_W-1:0] res_trk;
  wire                                 res_wait_way;
  wire                                 res_wait_free;
  wire                                 res_wait_recall;
  wire [                    VIC_W-1:0] res_wait_vic;
  wire [               `CVH_VIC_W-1:0] sf_wait_vic;
  wire                                 res_hold_way;
  wire [                    SET_W-1:0] res_set;
  wire [                          3:0] res_way;
  wire                                 res_snp_valid;
  wire [            `CVH_SNP_OP_W-1:0] res_snp_op;
  wire [               `CVH_CORES-1:0] res_snp_targets;
  wire                                 res_fwd_valid;
  wire [              `CVH_CORE_W-1:0] res_fwd_core;
  wire [                          1:0] res_grant;
  wire                                 res_rd_now;
  wire                                 res_rd_nofwd;
  wire [                          1:0] res_reply;
  wire [            `CVH_GSTATE_W-1:0] res_gstate;
  wire                                 res_dirty;
  wire                                 res_need_ack;
  wire                                 res_recall_valid;
  wire [                `CVH_LA_W-1:0] res_recall_la;
  wire [             `CVH_STATE_W-1:0] res_recall_state;
  wire [               `CVH_CORES-1:0] res_recall_presence;

  // Fast Grant
  wire             fg_valid;
  wire [TRK_W-1:0] fg_trk;
  wire             fg_ready;
  wire             fg_sent_valid;
  wire [TRK_W-1:0] fg_sent_trk;

  // Tracker flags and fields
  wire [       TRACKERS*`CVH_LA_W-1:0] trk_la;
  wire [     TRACKERS*`CVH_CORE_W-1:0] trk_src;
  wire [      TRACKERS*`CVH_TXN_W-1:0] trk_txn;
  wire [                 TRACKERS-1:0] trk_dirty;
  wire [                 TRACKERS-1:0] trk_snp_req;
  wire [   TRACKERS*`CVH_SNP_OP_W-1:0] trk_snp_op;
  wire [      TRACKERS*`CVH_CORES-1:0] trk_snp_targets;
  wire [                 TRACKERS-1:0] trk_rd_req;
  wire [                 TRACKERS-1:0] trk_msg_req;
  wire [  TRACKERS*`CVH_MRSP_OP_W-1:0] trk_msg_op;

  // Service pulses
  wire                                     snp_sent_valid;
  wire [                        TRK_W-1:0] snp_sent_trk;
  wire [               `CVH_RSP_SLOTS-1:0] rsp_valid;
  wire [               `CVH_RSP_SLOTS-1:0] rsp_fwded;
  wire [               `CVH_RSP_SLOTS-1:0] ack_valid;
  wire [         `CVH_RSP_SLOTS*TRK_W-1:0] rsp_trk;
  wire [   `CVH_RSP_SLOTS*`CVH_CORE_W-1:0] vic_rsp_src;
  wire [                     TRACKERS-1:0] trk_acking;
  wire                                     drsp_valid;
  wire [                        TRK_W-1:0] drsp_trk;
  // verilator lint_off UNUSEDSIGNAL
  // Tracker snoop data is taken whole, so its dirty flag has no reader.
  wire                                 drsp_dirty;
  // verilator lint_on UNUSEDSIGNAL

  // Senders of answers and CompAcks at the trackers
  wire [   `CVH_RSP_SLOTS*`CVH_CORE_W-1:0] rsp_src;
  reg  [                  `CVH_CORE_W-1:0] dat_src_reg;
  reg  [                  `CVH_CORE_W-1:0] drsp_src_reg;
  wire                                     dfirst_valid;
  wire [                        TRK_W-1:0] dfirst_trk;
  wire [                  `CVH_CORE_W-1:0] dfirst_src;
  wire                                     dfirst_taken;
  wire [                  `CVH_HTID_W-1:0] err_tracker_proto_htid;
  wire                                     err_tracker_proto_data;
  wire                                     err_snoop_proto_named;
  wire [                  `CVH_HTID_W-1:0] err_snoop_proto_htid;
  wire                                 rd_issue_valid;
  wire [                    TRK_W-1:0] rd_issue_trk;
  wire                                 rd_done_valid;
  wire [                    TRK_W-1:0] rd_done_trk;
  wire [            TRACKERS*LB_W-1:0] trk_buf;
  wire                                 data_sent_valid;
  wire [                     LB_W-1:0] data_sent_buf;
  wire                                 det_valid;
  wire [                    TRK_W-1:0] det_trk;
  wire [              `CVH_CORE_W-1:0] det_src;
  wire [               `CVH_TXN_W-1:0] det_txn;
  wire [            `CVH_GSTATE_W-1:0] det_gstate;
  wire                                 det_need_ack;
  wire                                 det_hold;
  wire [                    SET_W-1:0] det_set;
  wire [                          3:0] det_way;
  wire [                LINE_BUFS-1:0] lb_data_req;
  wire [    LINE_BUFS*`CVH_CORE_W-1:0] lb_src;
  wire [     LINE_BUFS*`CVH_TXN_W-1:0] lb_txn;
  wire [  LINE_BUFS*`CVH_GSTATE_W-1:0] lb_gstate;
  wire [                LINE_BUFS-1:0] lb_acking;
  wire [           `CVH_RSP_SLOTS-1:0] lb_ack_valid;
  wire [      `CVH_RSP_SLOTS*LB_W-1:0] lb_ack_buf;
  wire [                LINE_BUFS-1:0] lb_held;
  wire [      LINE_BUFS*`CVH_LA_W-1:0] lb_la;
  wire [              LINE_BUFS*6-1:0] lb_wait_flags;
  wire                                 lb_line_hit;
  wire [                     LB_W-1:0] lb_line_idx;
  wire [                         11:0] lb_bw_ways;
  wire                                 lb_set_held;
  wire                                 lb_free_hold;
  wire [                    SET_W-1:0] lb_free_set;
  wire                                 msg_sent_valid;
  wire [                    TRK_W-1:0] msg_sent_trk;
  wire                                 wdata_done_valid;
  wire [                    TRK_W-1:0] wdata_done_trk;

  // Victim entries and memory writes
  wire                                 vic_free_valid;
  wire [                    VIC_W-1:0] vic_free_idx;
  wire                                 vic_alloc_valid;
  wire [                    TRK_W-1:0] vic_alloc_trk;
  wire [                `CVH_LA_W-1:0] vic_alloc_la;
  wire [                  VICTIMS-1:0] vic_wr_req;
  wire [        VICTIMS*`CVH_LA_W-1:0] vic_la;
  wire                                 wr_issue_valid;
  wire [                    VIC_W-1:0] wr_issue_vic;
  wire                                 wr_done_valid;
  wire [                    VIC_W-1:0] wr_done_vic;
  wire [                          1:0] wr_done_resp;
  wire                                 wr_done_retry;
  wire [                `CVH_LA_W-1:0] hold_la;
  wire                                 hold_hit;

  // Data buffer ports
  wire                                 lb_wr_valid;
  wire [                 LB_ROW_W-1:0] lb_wr_row;
  wire [              `CVH_DATA_W-1:0] lb_wr_data;
  wire                                 lb_wr_poison;
  wire                                 lb_rd_valid;
  wire [                 LB_ROW_W-1:0] lb_rd_row;
  wire                                 lb_rd_data_valid;
  wire [              `CVH_DATA_W-1:0] lb_rd_data;
  wire                                 lb_rd_poison;
  wire                                 lb_rd_corr;
  wire                                 lb_rd_uncorr;
  wire [                 LB_ROW_W-1:0] lb_rd_err_row;
  wire [                          1:0] lb_rd_err_word;
  wire [                          7:0] lb_rd_err_syndrome;
  wire                                 vd_wr_valid;
  wire [                 VD_ROW_W-1:0] vd_wr_row;
  wire [              `CVH_DATA_W-1:0] vd_wr_data;
  wire                                 vd_wr_poison;
  wire                                 vd_rd_valid;
  wire [                 VD_ROW_W-1:0] vd_rd_row;
  wire                                 vd_rd_data_valid;
  wire [              `CVH_DATA_W-1:0] vd_rd_data;
  wire                                 vd_rd_poison;
  wire                                 vd_rd_corr;
  wire                                 vd_rd_uncorr;
  wire [                 VD_ROW_W-1:0] vd_rd_err_row;
  wire [                          1:0] vd_rd_err_word;
  wire [                          7:0] vd_rd_err_syndrome;
  wire [                `CVH_LA_W-1:0] vd_rd_la;

  // Home-executed operations
  wire                                          atomic_take;
  wire                                          io_head_valid;
  wire [                     `CVH_REQ_OP_W-1:0] io_head_opcode;
  wire [                         `CVH_LA_W-1:0] io_head_la;
  wire [                     `CVH_IO_TAG_W-1:0] io_head_tag;
  wire                                          io_head_take;
  wire [      `CVH_LINE_STRB_W+`CVH_LINE_W-1:0] io_taken_payload;
  wire [                          TRACKERS-1:0] hop_home;
  wire [                          TRACKERS-1:0] hop_hold;
  wire [                          TRACKERS-1:0] trk_rsp_done;
  wire [                          TRACKERS-1:0] hop_snp_want;
  wire [                          TRACKERS-1:0] hop_snp_got;
  wire                                          hop_snp_rd_valid;
  wire [                            LB_ROW_W-1:0] hop_snp_rd_row;
  // verilator lint_off UNUSEDSIGNAL
  // The sequencer reads both sources at fixed latency.
  wire                                          hop_snp_rd_data_valid;
  wire                                          cp_rd_data_valid;
  // verilator lint_on UNUSEDSIGNAL
  wire [                       `CVH_DATA_W-1:0] hop_snp_rd_data;
  wire                                          hop_snp_rd_poison;
  wire                                          hop_snp_rd_corr;
  wire                                          hop_snp_rd_uncorr;
  wire                                          hop_pay_rd_valid;
  wire [                             TRK_W-1:0] hop_pay_rd_trk;
  wire [      `CVH_LINE_STRB_W+`CVH_LINE_W-1:0] hop_pay_rd_data;
  wire                                          hop_lb_hold;
  wire                                          hop_vd_hold;
  wire                                          cp_rd_valid;
  wire [                          LB_ROW_W-1:0] cp_rd_row;
  wire [                               TRK_W:0] hop_lb_rd_row;
  wire                                          hop_vic_claim;
  wire                                          hop_vic_alloc_valid;
  wire [                             TRK_W-1:0] hop_vic_alloc_trk;
  wire                                          cp_done_valid;
  wire [                             VIC_W-1:0] cp_done_vic;
  wire                                          cp_wr_valid;
  wire [                          VD_ROW_W-1:0] cp_wr_row;
  wire [                       `CVH_DATA_W-1:0] cp_wr_data;
  wire                                          cp_wr_poison;
  wire                                          at_valid;
  wire                                          at_ready;
  wire [                             TRK_W-1:0] at_trk;
  wire                                          dsend_at_ready;
  wire                                          at_sent_valid;
  wire [                             TRK_W-1:0] at_sent_trk;

  // AtomicData names its tracker, so it waits while the tracker's previous
  // transaction still expects a CompAck. The sequencer sees the same gate on
  // the ready, so it lets go of the beat only when cvh_dsend takes it.
  wire                   at_clear = !trk_acking[at_trk];
  wire                   at_send = at_valid && at_clear;
  wire [`CVH_DATA_W-1:0] at_data;
  wire                   at_poison;
  wire                   egr_vic_alloc_valid;
  wire [      TRK_W-1:0] egr_vic_alloc_trk;
  wire                   egr_vic_free_named;

  // Set recovery
  wire                                 res_wait_park;
  wire [                          1:0] rcv_park_valid;
  wire [                  2*SET_W-1:0] rcv_park_set;
  wire                                 rcv_wake;
  wire [                 TRACKERS-1:0] trk_looked;
  wire [                     ACKS-1:0] acking_valid;
  wire [           ACKS*`CVH_LA_W-1:0] acking_la;
  wire                                 rcv_rsv_req;
  wire                                 rcv_rsv_done;
  wire [                    VIC_W-1:0] rcv_rsv_first;
  wire                                 rcv_release;
  wire                                 rcv_snp_req;
  wire [                `CVH_LA_W-1:0] rcv_snp_la;
  wire [                `CVH_LA_W-1:0] rcv_snp_mask;
  wire                                 rcv_collect;
  wire                                 rcv_owed;
  wire [                  VICTIMS-1:0] vic_snp_inv_set;
  wire                                 rcv_row_req;
  wire [                    SET_W-1:0] rcv_row_set;
  wire                                 rcv_row_done;
  wire                                 rcv_drop;
  wire                                 rcv_recovering;
  // The recovery time is read by the bound checker and the testbench.
  // verilator lint_off UNUSEDSIGNAL
  wire                                 rcv_time_valid;
  wire [                         15:0] rcv_time;
  // verilator lint_on UNUSEDSIGNAL

  // Full-set retry
  wire                                 alloc_resv;
  wire [                    TRK_W-1:0] bw_trk;
  wire                                 bw_full;
  wire                                 rty_room;
  wire                                 rel_retry;
  wire [              `CVH_CORE_W-1:0] rel_src;
  wire [               `CVH_TXN_W-1:0] rel_txn;

  // ==========================================================================
  // Ingress
  // ==========================================================================

  cvh_ingress #(
      .TRACKERS(TRACKERS)
  ) u_ingress (
      .clk            (clk),
      .rst_n          (rst_n),
      .slice_id       (slice_id),
      .init_done      (init_done),
      .s_req_valid    (s_req_valid),
      .s_req_ready    (s_req_ready),
      .s_req_opcode   (s_req_opcode),
      .s_req_addr     (s_req_addr),
      .s_req_src      (s_req_src),
      .s_req_txn      (s_req_txn),
      .s_req_resv     (s_req_resv),
      .s_req_atop     (s_req_atop),
      .s_req_atsize   (s_req_atsize),
      .s_req_operand  (s_req_operand),
      .s_req_compare  (s_req_compare),
      .s_req_crd      (s_req_crd),
      .alloc_valid    (alloc_valid),
      .alloc_trk      (alloc_trk),
      .alloc_class    (alloc_class),
      .alloc_opcode   (alloc_opcode),
      .alloc_la       (alloc_la),
      .alloc_src      (alloc_src),
      .alloc_txn      (alloc_txn),
      .trk_free       (trk_free),
      .rel_valid      (rel_valid),
      .rel_trk        (rel_trk),
      .rel_class      (rel_class),
      .ing_msg_valid  (ing_msg_valid),
      .ing_msg_ready  (ing_msg_ready),
      .ing_msg_op     (ing_msg_op),
      .ing_msg_tgt    (ing_msg_tgt),
      .ing_msg_txn    (ing_msg_txn),
      .ing_msg_class  (ing_msg_class),
      .err_proto_valid(err_ingress_proto_valid),
      .err_proto_code (err_ingress_proto_code),
      .atomic_take    (atomic_take),
      .io_head_valid  (io_head_valid),
      .io_head_opcode (io_head_opcode),
      .io_head_la     (io_head_la),
      .io_head_tag    (io_head_tag),
      .io_head_take   (io_head_take),
      .alloc_resv     (alloc_resv),
      .rel_retry      (rel_retry),
      .rel_src        (rel_src),
      .rel_txn        (rel_txn),
      .rty_room       (rty_room)
  );

  // ==========================================================================
  // Tracker
  // ==========================================================================

  cvh_tracker #(
      .TRACKERS(TRACKERS),
      .VICTIMS (VICTIMS),
      .SF_SETS (SF_SETS),
      .ACKS    (ACKS),
      .LINE_BUFS(LINE_BUFS)
  ) u_tracker (
      .clk             (clk),
      .rst_n           (rst_n),
      .alloc_valid     (alloc_valid),
      .alloc_trk       (alloc_trk),
      .alloc_class     (alloc_class),
      .alloc_opcode    (alloc_opcode),
      .alloc_la        (alloc_la),
      .alloc_src       (alloc_src),
      .alloc_txn       (alloc_txn),
      .trk_free        (trk_free),
      .rel_valid       (rel_valid),
      .rel_trk         (rel_trk),
      .rel_class       (rel_class),
      .rc_alloc_hit    (rc_alloc_hit),
      .rc_alloc_vic    (rc_alloc_vic),
      .vic_recalling   (vic_recalling),
      .rc_entry_ok     (rc_entry_ok),
      .new_valid       (new_valid),
      .new_ready       (new_ready),
      .new_trk         (new_trk),
      .new_opcode      (new_opcode),
      .new_la          (new_la),
      .new_src         (new_src),
      .rep_valid       (rep_valid),
      .rep_ready       (rep_ready),
      .rep_trk         (rep_trk),
      .rep_opcode      (rep_opcode),
      .rep_la          (rep_la),
      .rep_src         (rep_src),
      .bw_set          (bw_set),
      .bw_ways         (bw_ways),
      .res_valid       (res_valid),
      .res_trk         (res_trk),
      .res_wait_way    (res_wait_way),
      .res_wait_free   (res_wait_free),
      .res_wait_recall (res_wait_recall),
      .res_wait_vic    (res_wait_vic),
      .res_hold_way    (res_hold_way),
      .res_set         (res_set),
      .res_way         (res_way),
      .res_snp_valid   (res_snp_valid),
      .res_snp_op      (res_snp_op),
      .res_snp_targets (res_snp_targets),
      .res_fwd_valid   (res_fwd_valid),
      .res_fwd_core    (res_fwd_core),
      .res_grant       (res_grant),
      .res_rd_now      (res_rd_now),
      .res_rd_nofwd    (res_rd_nofwd),
      .res_reply       (res_reply),
      .res_gstate      (res_gstate),
      .res_dirty       (res_dirty),
      .res_need_ack    (res_need_ack),
      .trk_la          (trk_la),
      .trk_src         (trk_src),
      .trk_txn         (trk_txn),
      .trk_dirty       (trk_dirty),
      .trk_snp_req     (trk_snp_req),
      .trk_snp_op      (trk_snp_op),
      .trk_snp_targets (trk_snp_targets),
      .trk_rd_req      (trk_rd_req),
      .trk_msg_req     (trk_msg_req),
      .trk_msg_op      (trk_msg_op),
      .trk_acking      (trk_acking),
      .snp_sent_valid  (snp_sent_valid),
      .snp_sent_trk    (snp_sent_trk),
      .rsp_valid       (rsp_valid),
      .rsp_fwded       (rsp_fwded),
      .ack_valid       (ack_valid),
      .rsp_trk         (rsp_trk),
      .rsp_src         (rsp_src),
      .drsp_valid      (drsp_valid),
      .drsp_trk        (drsp_trk),
      .drsp_src        (drsp_src_reg),
      .dfirst_valid    (dfirst_valid),
      .dfirst_trk      (dfirst_trk),
      .dfirst_src      (dfirst_src),
      .dfirst_taken    (dfirst_taken),
      .rd_issue_valid  (rd_issue_valid),
      .rd_issue_trk    (rd_issue_trk),
      .rd_done_valid   (rd_done_valid),
      .rd_done_trk     (rd_done_trk),
      .msg_sent_valid  (msg_sent_valid),
      .msg_sent_trk    (msg_sent_trk),
      .fg_sent_valid   (fg_sent_valid),
      .fg_sent_trk     (fg_sent_trk),
      .wdata_done_valid(wdata_done_valid),
      .wdata_done_trk  (wdata_done_trk),
      .trk_home        (hop_home),
      .trk_home_hold   (hop_hold),
      .trk_rsp_done    (trk_rsp_done),
      .timeout_en      (ctrl_timeout_en),
      .timeout_limit   (ctrl_timeout_limit),
      .timeout_valid   (err_timeout_valid),
      .timeout_htid    (err_timeout_htid),
      .timeout_wait    (err_timeout_wait),
      .proto_err_valid (err_tracker_proto_valid),
      .proto_err_count (err_tracker_proto_count),
      .proto_err_code  (err_tracker_proto_code),
      .proto_err_htid  (err_tracker_proto_htid),
      .proto_err_data  (err_tracker_proto_data),
      .res_wait_park   (res_wait_park),
      .rcv_wake        (rcv_wake),
      .trk_looked      (trk_looked),
      .acking_valid    (acking_valid),
      .acking_la       (acking_la),
      .trk_buf         (trk_buf),
      .det_valid       (det_valid),
      .det_trk         (det_trk),
      .det_src         (det_src),
      .det_txn         (det_txn),
      .det_gstate      (det_gstate),
      .det_need_ack    (det_need_ack),
      .det_hold        (det_hold),
      .det_set         (det_set),
      .det_way         (det_way),
      .lb_held         (lb_held),
      .lb_wait_flags   (lb_wait_flags),
      .lb_line_hit     (lb_line_hit),
      .lb_line_idx     (lb_line_idx),
      .lb_bw_ways      (lb_bw_ways),
      .lb_set_held     (lb_set_held),
      .lb_free_hold    (lb_free_hold),
      .lb_free_set     (lb_free_set),
      .alloc_resv      (alloc_resv),
      .bw_trk          (bw_trk),
      .bw_full         (bw_full),
      .rty_room        (rty_room),
      .rel_retry       (rel_retry),
      .rel_src         (rel_src),
      .rel_txn         (rel_txn)
  );

  // ==========================================================================
  // Snoop filter
  // ==========================================================================

  cvh_sf #(
      .SF_SETS (SF_SETS),
      .TRACKERS(TRACKERS)
  ) u_sf (
      .clk                (clk),
      .rst_n              (rst_n),
      .slice_id           (slice_id),
      .init_done          (init_done),
      .new_valid          (new_valid),
      .new_ready          (new_ready),
      .new_trk            (new_trk),
      .new_opcode         (new_opcode),
      .new_la             (new_la),
      .new_src            (new_src),
      .rep_valid          (rep_valid),
      .rep_ready          (rep_ready),
      .rep_trk            (rep_trk),
      .rep_opcode         (rep_opcode),
      .rep_la             (rep_la),
      .rep_src            (rep_src),
      .bw_set             (bw_set),
      .bw_trk             (bw_trk),
      .bw_ways            (bw_ways),
      .bw_full            (bw_full),
      .rc_query_line      (rc_query_line),
      .rc_query_hit       (rc_query_hit),
      .rc_query_vic       ({{(`CVH_VIC_W - VIC_W) {1'b0}}, rc_query_vic}),
      .rc_entry_ok        (rc_entry_ok),
      .recall_take        (recall_take),
      .res_valid          (res_valid),
      .res_trk            (res_trk),
      .res_wait_way       (res_wait_way),
      .res_wait_free      (res_wait_free),
      .res_wait_park      (res_wait_park),
      .res_wait_recall    (res_wait_recall),
      .res_wait_vic       (sf_wait_vic),
      .res_hold_way       (res_hold_way),
      .res_set            (res_set),
      .res_way            (res_way),
      .res_snp_valid      (res_snp_valid),
      .res_snp_op         (res_snp_op),
      .res_snp_targets    (res_snp_targets),
      .res_fwd_valid      (res_fwd_valid),
      .res_fwd_core       (res_fwd_core),
      .res_grant          (res_grant),
      .res_rd_now         (res_rd_now),
      .res_rd_nofwd       (res_rd_nofwd),
      .res_reply          (res_reply),
      .res_gstate         (res_gstate),
      .res_dirty          (res_dirty),
      .res_need_ack       (res_need_ack),
      .res_recall_valid   (res_recall_valid),
      .res_recall_la      (res_recall_la),
      .res_recall_state   (res_recall_state),
      .res_recall_presence(res_recall_presence),
      .fg_valid           (fg_valid),
      .fg_trk             (fg_trk),
      .fg_ready           (fg_ready),
      .scrub_en           (ctrl_scrub_en),
      .scrub_rate         (ctrl_scrub_rate),
      .inj_arm            (sf_inj_arm),
      .inj_double         (inj_double),
      .inj_repeat         (inj_repeat),
      .inj_random         (inj_random),
      .inj_interval       (inj_interval),
      .inj_bit            (inj_bit),
      .inj_word           (inj_word),
      .inj_done           (sf_inj_done),
      .err_reports        (err_sf_reports),
      .recover_valid      (sf_recover_valid),
      .recover_set        (sf_recover_set),
      .rcv_drop           (rcv_drop),
      .rcv_park_valid     (rcv_park_valid),
      .rcv_park_set       (rcv_park_set),
      .rcv_row_req        (rcv_row_req),
      .rcv_row_set        (rcv_row_set),
      .rcv_row_done       (rcv_row_done),
      .init_active        (sf_init_active),
      .init_row           (sf_init_row),
      .row_rd_valid       (sf_rd_valid),
      .row_rd_set         (sf_rd_set),
      .row_rd_data        (sf_rd_data),
      .row_wr_valid       (sf_wr_valid),
      .row_wr_set         (sf_wr_set),
      .row_wr_data        (sf_wr_data),
      .queue_count        (sf_queue_count)
  );

  cvh_sf_store #(
      .SF_SETS(SF_SETS)
  ) u_sf_store (
      .clk        (clk),
      .rst_n      (rst_n),
      .init_active(sf_init_active),
      .init_row   (sf_init_row),
      .rd_valid   (sf_rd_valid),
      .rd_set     (sf_rd_set),
      .rd_data    (sf_rd_data),
      .wr_valid   (sf_wr_valid),
      .wr_set     (sf_wr_set),
      .wr_data    (sf_wr_data),
      .queue_count(sf_queue_count)
  );

  // The snoop filter keeps victim entry numbers at their message width
  assign res_wait_vic = sf_wait_vic[VIC_W-1:0];

  // ==========================================================================
  // Set recovery
  // ==========================================================================

  cvh_recover #(
      .SF_SETS (SF_SETS),
      .TRACKERS(TRACKERS),
      .VICTIMS (VICTIMS),
      .ACKS    (ACKS + LINE_BUFS)
  ) u_recover (
      .clk               (clk),
      .rst_n             (rst_n),
      .slice_id          (slice_id),
      .det_valid         (sf_recover_valid),
      .det_set           (sf_recover_set),
      .det_drop          (rcv_drop),
      .park_valid        (rcv_park_valid),
      .park_set          (rcv_park_set),
      .park_wake         (rcv_wake),
      .trk_looked        (trk_looked),
      .trk_la            (trk_la),
      .acking_valid      ({lb_held, acking_valid}),
      .acking_la         ({lb_la, acking_la}),
      .vic_recalling     (vic_recalling),
      .vic_la            (vic_la),
      .rsv_req           (rcv_rsv_req),
      .rsv_done          (rcv_rsv_done),
      .rsv_first         (rcv_rsv_first),
      .rsv_release       (rcv_release),
      .snp_req           (rcv_snp_req),
      .snp_la            (rcv_snp_la),
      .snp_mask          (rcv_snp_mask),
      .collect           (rcv_collect),
      .vic_snp_sent_valid(vic_snp_sent_valid),
      .vic_snp_sent_vic  (vic_snp_sent_vic),
      .rsp_owed          (rcv_owed),
      .row_req           (rcv_row_req),
      .row_set           (rcv_row_set),
      .row_done          (rcv_row_done),
      .recovering        (rcv_recovering),
      .time_valid        (rcv_time_valid),
      .time_cycles       (rcv_time)
  );

  // ==========================================================================
  // Snoops and responses
  // ==========================================================================

  cvh_snoop #(
      .TRACKERS (TRACKERS),
      .VICTIMS  (VICTIMS),
      .LINE_BUFS(LINE_BUFS)
  ) u_snoop (
      .clk               (clk),
      .rst_n             (rst_n),
      .slice_id          (slice_id),
      .init_done         (init_done),
      .trk_snp_req       (trk_snp_req),
      .trk_snp_op        (trk_snp_op),
      .trk_snp_targets   (trk_snp_targets),
      .trk_la            (trk_la),
      .trk_src           (trk_src),
      .trk_txn           (trk_txn),
      .snp_sent_valid    (snp_sent_valid),
      .snp_sent_trk      (snp_sent_trk),
      .vic_snp_req       (vic_snp_req),
      .vic_snp_rd_vic    (vic_snp_rd_vic),
      .vic_snp_rd_la     (vic_snp_rd_la),
      .vic_snp_rd_targets(vic_snp_rd_targets),
      .vic_snp_sent_valid(vic_snp_sent_valid),
      .vic_snp_sent_vic  (vic_snp_sent_vic),
      .vic_recalling     (vic_recalling),
      .vic_collecting    (vic_collecting),
      .lb_held           (lb_held),
      .lb_acking         (lb_acking),
      .lb_src            (lb_src),
      .m_snp_valid       (m_snp_valid),
      .m_snp_ready       (m_snp_ready),
      .m_snp_opcode      (m_snp_opcode),
      .m_snp_addr        (m_snp_addr),
      .m_snp_targets     (m_snp_targets),
      .m_snp_htid        (m_snp_htid),
      .m_snp_fwd_core    (m_snp_fwd_core),
      .m_snp_fwd_txn     (m_snp_fwd_txn),
      .s_rsp_valid       (s_rsp_valid),
      .s_rsp_ready       (s_rsp_ready),
      .s_rsp_slot_valid  (s_rsp_slot_valid),
      .s_rsp_opcode      (s_rsp_opcode),
      .s_rsp_htid        (s_rsp_htid),
      .s_rsp_src         (s_rsp_src),
      .s_rsp_crd         (s_rsp_crd),
      .rsp_valid         (rsp_valid),
      .rsp_fwded         (rsp_fwded),
      .ack_valid         (ack_valid),
      .rsp_trk           (rsp_trk),
      .rsp_src           (rsp_src),
      .vic_rsp_valid     (vic_rsp_valid),
      .vic_rsp_vic       (vic_rsp_vic),
      .vic_rsp_src       (vic_rsp_src),
      .lb_ack_valid      (lb_ack_valid),
      .lb_ack_buf        (lb_ack_buf),
      .proto_err_count   (err_snoop_proto_count),
      .proto_err_code    (err_snoop_proto_code),
      .proto_err_named   (err_snoop_proto_named),
      .proto_err_htid    (err_snoop_proto_htid),
      .vic_snp_inv_set   (vic_snp_inv_set),
      .inv_set_la        (rcv_snp_la)
  );

  // Sender of a SnpRespData, in step with the victim unit's intake register
  // and its drsp pulse two cycles after the transfer of the second beat
  always @(posedge clk) begin
    if (s_dat_valid && s_dat_ready) begin
      dat_src_reg <= s_dat_src;
    end
    drsp_src_reg <= dat_src_reg;
  end

  // ==========================================================================
  // Response channel
  // ==========================================================================

  cvh_egress #(
      .TRACKERS(TRACKERS),
      .VICTIMS (VICTIMS)
  ) u_egress (
      .clk            (clk),
      .rst_n          (rst_n),
      .fg_valid       (fg_valid),
      .fg_trk         (fg_trk),
      .fg_ready       (fg_ready),
      .fg_sent_valid  (fg_sent_valid),
      .fg_sent_trk    (fg_sent_trk),
      .trk_acking     (trk_acking),
      .trk_msg_req    (trk_msg_req),
      .trk_msg_op     (trk_msg_op),
      .trk_src        (trk_src),
      .trk_txn        (trk_txn),
      .trk_dirty      (trk_dirty),
      .msg_sent_valid (msg_sent_valid),
      .msg_sent_trk   (msg_sent_trk),
      .ing_msg_valid  (ing_msg_valid),
      .ing_msg_ready  (ing_msg_ready),
      .ing_msg_op     (ing_msg_op),
      .ing_msg_tgt    (ing_msg_tgt),
      .ing_msg_txn    (ing_msg_txn),
      .ing_msg_class  (ing_msg_class),
      .vic_free_valid (vic_free_valid && !hop_vic_claim),
      .vic_free_idx   (vic_free_idx),
      .vic_alloc_valid(egr_vic_alloc_valid),
      .vic_alloc_trk  (egr_vic_alloc_trk),
      .vic_free_named (egr_vic_free_named),
      .m_rsp_valid    (m_rsp_valid),
      .m_rsp_ready    (m_rsp_ready),
      .m_rsp_opcode   (m_rsp_opcode),
      .m_rsp_tgt      (m_rsp_tgt),
      .m_rsp_txn      (m_rsp_txn),
      .m_rsp_htid     (m_rsp_htid),
      .m_rsp_dirty    (m_rsp_dirty),
      .m_rsp_class    (m_rsp_class)
  );

  // ==========================================================================
  // CompData sender
  // ==========================================================================

  cvh_dsend #(
      .TRACKERS (TRACKERS),
      .LINE_BUFS(LINE_BUFS)
  ) u_dsend (
      .clk             (clk),
      .rst_n           (rst_n),
      .lb_data_req     (lb_data_req),
      .lb_src          (lb_src),
      .lb_txn          (lb_txn),
      .lb_gstate       (lb_gstate),
      .trk_src         (trk_src),
      .trk_txn         (trk_txn),
      .lb_rd_valid     (lb_rd_valid),
      .lb_rd_row       (lb_rd_row),
      .lb_rd_data_valid(lb_rd_data_valid),
      .lb_rd_data      (lb_rd_data),
      .lb_rd_poison    (lb_rd_poison),
      .m_dat_valid     (m_dat_valid),
      .m_dat_ready     (m_dat_ready),
      .m_dat_opcode    (m_dat_opcode),
      .m_dat_tgt       (m_dat_tgt),
      .m_dat_txn       (m_dat_txn),
      .m_dat_htid      (m_dat_htid),
      .m_dat_state     (m_dat_state),
      .m_dat_beat      (m_dat_beat),
      .m_dat_data      (m_dat_data),
      .m_dat_poison    (m_dat_poison),
      .data_sent_valid (data_sent_valid),
      .data_sent_buf   (data_sent_buf),
      .pick_hold       (hop_lb_hold),
      .at_valid        (at_send),
      .at_ready        (dsend_at_ready),
      .at_trk          (at_trk),
      .at_data         (at_data),
      .at_poison       (at_poison),
      .at_sent_valid   (at_sent_valid),
      .at_sent_trk     (at_sent_trk)
  );

  assign at_ready = dsend_at_ready && at_clear;

  // Row of the line buffer of a home operation's tracker
  assign cp_rd_row = {trk_buf[hop_lb_rd_row[TRK_W:1]*LB_W+:LB_W], hop_lb_rd_row[0]};

  // ==========================================================================
  // Memory port
  // ==========================================================================

  cvh_mem #(
      .MEM_READS(MEM_READS),
      .TRACKERS (TRACKERS),
      .LINE_BUFS(LINE_BUFS),
      .VICTIMS  (VICTIMS),
      .SF_SETS  (SF_SETS)
  ) u_mem (
      .clk             (clk),
      .rst_n           (rst_n),
      .init_done       (init_done),
      .ctrl_mem_retry  (ctrl_mem_retry),
      .trk_rd_req      (trk_rd_req),
      .trk_la          (trk_la),
      .hold_la         (hold_la),
      .hold_hit        (hold_hit),
      .rd_issue_valid  (rd_issue_valid),
      .rd_issue_trk    (rd_issue_trk),
      .rd_done_valid   (rd_done_valid),
      .rd_done_trk     (rd_done_trk),
      .rel_valid       (rel_valid),
      .rel_trk         (rel_trk),
      .trk_buf         (trk_buf),
      .det_valid       (det_valid),
      .det_trk         (det_trk),
      .det_src         (det_src),
      .det_txn         (det_txn),
      .det_gstate      (det_gstate),
      .det_need_ack    (det_need_ack),
      .det_hold        (det_hold),
      .det_set         (det_set),
      .det_way         (det_way),
      .lb_data_req     (lb_data_req),
      .lb_src          (lb_src),
      .lb_txn          (lb_txn),
      .lb_gstate       (lb_gstate),
      .data_sent_valid (data_sent_valid),
      .data_sent_buf   (data_sent_buf),
      .lb_acking       (lb_acking),
      .lb_ack_valid    (lb_ack_valid),
      .lb_ack_buf      (lb_ack_buf),
      .lb_held         (lb_held),
      .lb_la           (lb_la),
      .lb_wait_flags   (lb_wait_flags),
      .alloc_la        (alloc_la),
      .lb_line_hit     (lb_line_hit),
      .lb_line_idx     (lb_line_idx),
      .bw_set          (bw_set),
      .lb_bw_ways      (lb_bw_ways),
      .res_set         (res_set),
      .lb_set_held     (lb_set_held),
      .lb_free_hold    (lb_free_hold),
      .lb_free_set     (lb_free_set),
      .lb_wr_valid     (lb_wr_valid),
      .lb_wr_row       (lb_wr_row),
      .lb_wr_data      (lb_wr_data),
      .lb_wr_poison    (lb_wr_poison),
      .vic_wr_req      (vic_wr_req),
      .vic_la          (vic_la),
      .vd_rd_valid     (vd_rd_valid),
      .vd_rd_row       (vd_rd_row),
      .vd_rd_data_valid(vd_rd_data_valid),
      .vd_rd_data      (vd_rd_data),
      .vd_rd_poison    (vd_rd_poison),
      .wr_issue_valid  (wr_issue_valid),
      .wr_issue_vic    (wr_issue_vic),
      .wr_done_valid   (wr_done_valid),
      .wr_done_vic     (wr_done_vic),
      .wr_done_resp    (wr_done_resp),
      .wr_done_retry   (wr_done_retry),
      .vd_rd_la        (vd_rd_la),
      .rd_err_report   (err_mem_read_report),
      .wr_err_report   (err_mem_write_report),
      .status_poison_all(status_poison_all),
      .status_flt_used (status_flt_used),
      .m_axi_awvalid   (m_axi_awvalid),
      .m_axi_awready   (m_axi_awready),
      .m_axi_awid      (m_axi_awid),
      .m_axi_awaddr    (m_axi_awaddr),
      .m_axi_awlen     (m_axi_awlen),
      .m_axi_awsize    (m_axi_awsize),
      .m_axi_awburst   (m_axi_awburst),
      .m_axi_wvalid    (m_axi_wvalid),
      .m_axi_wready    (m_axi_wready),
      .m_axi_wdata     (m_axi_wdata),
      .m_axi_wstrb     (m_axi_wstrb),
      .m_axi_wlast     (m_axi_wlast),
      .m_axi_wuser     (m_axi_wuser),
      .m_axi_bvalid    (m_axi_bvalid),
      .m_axi_bready    (m_axi_bready),
      .m_axi_bid       (m_axi_bid),
      .m_axi_bresp     (m_axi_bresp),
      .m_axi_arvalid   (m_axi_arvalid),
      .m_axi_arready   (m_axi_arready),
      .m_axi_arid      (m_axi_arid),
      .m_axi_araddr    (m_axi_araddr),
      .m_axi_arlen     (m_axi_arlen),
      .m_axi_arsize    (m_axi_arsize),
      .m_axi_arburst   (m_axi_arburst),
      .m_axi_rvalid    (m_axi_rvalid),
      .m_axi_rready    (m_axi_rready),
      .m_axi_rid       (m_axi_rid),
      .m_axi_rdata     (m_axi_rdata),
      .m_axi_rresp     (m_axi_rresp),
      .m_axi_rlast     (m_axi_rlast)
  );

  // ==========================================================================
  // Victim entries
  // ==========================================================================

  cvh_victim #(
      .VICTIMS (VICTIMS),
      .TRACKERS(TRACKERS)
  ) u_victim (
      .clk                (clk),
      .rst_n              (rst_n),
      .init_done          (init_done),
      .vic_free_valid     (vic_free_valid),
      .vic_free_idx       (vic_free_idx),
      .vic_alloc_valid    (vic_alloc_valid),
      .vic_alloc_trk      (vic_alloc_trk),
      .vic_alloc_la       (vic_alloc_la),
      .recall_take        (recall_take),
      .rc_entry_ok        (rc_entry_ok),
      .res_recall_valid   (res_recall_valid),
      .res_recall_la      (res_recall_la),
      .res_recall_state   (res_recall_state),
      .res_recall_presence(res_recall_presence),
      .vic_recalling      (vic_recalling),
      .rc_alloc_la        (alloc_la),
      .rc_alloc_hit       (rc_alloc_hit),
      .rc_alloc_vic       (rc_alloc_vic),
      .rc_query_line      (rc_query_line),
      .rc_query_hit       (rc_query_hit),
      .rc_query_vic       (rc_query_vic),
      .vic_snp_req        (vic_snp_req),
      .vic_snp_rd_vic     (vic_snp_rd_vic),
      .vic_snp_rd_la      (vic_snp_rd_la),
      .vic_snp_rd_targets (vic_snp_rd_targets),
      .vic_snp_sent_valid (vic_snp_sent_valid),
      .vic_snp_sent_vic   (vic_snp_sent_vic),
      .vic_rsp_valid      (vic_rsp_valid),
      .vic_rsp_vic        (vic_rsp_vic),
      .vic_rsp_src        (vic_rsp_src),
      .s_dat_valid        (s_dat_valid),
      .s_dat_ready        (s_dat_ready),
      .s_dat_opcode       (s_dat_opcode),
      .s_dat_htid         (s_dat_htid),
      .s_dat_src          (s_dat_src),
      .s_dat_addr         (s_dat_addr),
      .s_dat_dirty        (s_dat_dirty),
      .s_dat_beat         (s_dat_beat),
      .s_dat_data         (s_dat_data),
      .s_dat_poison       (s_dat_poison),
      .s_dat_crd          (s_dat_crd),
      .crd_hold           (hop_vd_hold),
      .vd_wr_valid        (vd_wr_valid),
      .vd_wr_row          (vd_wr_row),
      .vd_wr_data         (vd_wr_data),
      .vd_wr_poison       (vd_wr_poison),
      .wdata_done_valid   (wdata_done_valid),
      .wdata_done_trk     (wdata_done_trk),
      .vic_wr_req         (vic_wr_req),
      .vic_la             (vic_la),
      .wr_issue_valid     (wr_issue_valid),
      .wr_issue_vic       (wr_issue_vic),
      .wr_done_valid      (wr_done_valid),
      .wr_done_vic        (wr_done_vic),
      .wr_done_resp       (wr_done_resp),
      .wr_done_retry      (wr_done_retry),
      .drsp_valid         (drsp_valid),
      .drsp_trk           (drsp_trk),
      .drsp_dirty         (drsp_dirty),
      .hold_la            (hold_la),
      .hold_hit           (hold_hit),
      .proto_err_valid    (err_victim_proto_valid),
      .proto_err_code     (err_victim_proto_code),
      .proto_err_htid     (err_victim_proto_htid),
      .proto_rsp_count    (err_recall_proto_count),
      .proto_rsp_htid     (err_recall_proto_htid),
      .cp_done_valid      (cp_done_valid),
      .cp_done_vic        (cp_done_vic),
      .rcv_rsv_req        (rcv_rsv_req),
      .rcv_rsv_done       (rcv_rsv_done),
      .rcv_rsv_first      (rcv_rsv_first),
      .rcv_release        (rcv_release),
      .rcv_snp_req        (rcv_snp_req),
      .rcv_snp_la         (rcv_snp_la),
      .rcv_snp_mask       (rcv_snp_mask),
      .rcv_collect        (rcv_collect),
      .rcv_owed           (rcv_owed),
      .vic_snp_inv_set    (vic_snp_inv_set),
      .vic_collecting     (vic_collecting)
  );

  // ==========================================================================
  // Data buffers
  // ==========================================================================

  cvh_databuf #(
      .LINE_BUFS(LINE_BUFS),
      .VICTIMS  (VICTIMS)
  ) u_databuf (
      .clk             (clk),
      .rst_n           (rst_n),
      .lb_inj_arm      (inj_arm && (inj_target == INJ_TARGET_LB)),
      .vd_inj_arm      (inj_arm && (inj_target == INJ_TARGET_VD)),
      .inj_double      (inj_double),
      .inj_repeat      (inj_repeat),
      .inj_random      (inj_random),
      .inj_interval    (inj_interval),
      .inj_bit         (inj_bit),
      .inj_word        (inj_word),
      .lb_inj_done     (lb_inj_done),
      .vd_inj_done     (vd_inj_done),
      .lb_wr_valid     (lb_wr_valid),
      .lb_wr_row       (lb_wr_row),
      .lb_wr_data      (lb_wr_data),
      .lb_wr_poison    (lb_wr_poison),
      .lb_rd_valid     (lb_rd_valid),
      .lb_rd_row       (lb_rd_row),
      .lb_rd_data_valid(lb_rd_data_valid),
      .lb_rd_data      (lb_rd_data),
      .lb_rd_poison    (lb_rd_poison),
      .lb_rd_corr      (lb_rd_corr),
      .lb_rd_uncorr    (lb_rd_uncorr),
      .lb_rd_err_row   (lb_rd_err_row),
      .lb_rd_err_word  (lb_rd_err_word),
      .lb_rd_err_syndrome(lb_rd_err_syndrome),
      .vd_wr_valid     (vd_wr_valid),
      .vd_wr_row       (vd_wr_row),
      .vd_wr_data      (vd_wr_data),
      .vd_wr_poison    (vd_wr_poison),
      .vd_rd_valid     (vd_rd_valid),
      .vd_rd_row       (vd_rd_row),
      .vd_rd_data_valid(vd_rd_data_valid),
      .vd_rd_data      (vd_rd_data),
      .vd_rd_poison    (vd_rd_poison),
      .vd_rd_corr      (vd_rd_corr),
      .vd_rd_uncorr    (vd_rd_uncorr),
      .vd_rd_err_row   (vd_rd_err_row),
      .vd_rd_err_word  (vd_rd_err_word),
      .vd_rd_err_syndrome(vd_rd_err_syndrome),
      .cp_rd_valid     (cp_rd_valid),
      .cp_rd_row       (cp_rd_row),
      .cp_rd_data_valid(cp_rd_data_valid),
      .cp_wr_valid     (cp_wr_valid),
      .cp_wr_row       (cp_wr_row),
      .cp_wr_data      (cp_wr_data),
      .cp_wr_poison    (cp_wr_poison)
  );

  // ==========================================================================
  // Far atomics and I/O line operations
  // ==========================================================================

  // The copier and WriteDataGo share the victim offer, and the copier holds
  // the egress off it while a copy waits. The copier in turn keeps off the
  // offer while a WriteDataGo in the egress output register names it,
  // because that entry is allocated only when the message is accepted.
  // Both name a live tracker, so one read of its line serves either.
  assign vic_alloc_valid = egr_vic_alloc_valid || hop_vic_alloc_valid;
  assign vic_alloc_trk   = hop_vic_alloc_valid ? hop_vic_alloc_trk : egr_vic_alloc_trk;
  assign vic_alloc_la    = trk_la[vic_alloc_trk*`CVH_LA_W+:`CVH_LA_W];

  cvh_io_in u_io_in (
      .clk          (clk),
      .rst_n        (rst_n),
      .init_done    (init_done),
      .io_req_valid (io_req_valid),
      .io_req_ready (io_req_ready),
      .io_req_write (io_req_write),
      .io_req_la    (io_req_la),
      .io_req_tag   (io_req_tag),
      .io_req_strb  (io_req_strb),
      .io_req_data  (io_req_data),
      .head_valid   (io_head_valid),
      .head_opcode  (io_head_opcode),
      .head_la      (io_head_la),
      .head_tag     (io_head_tag),
      .head_take    (io_head_take),
      .taken_payload(io_taken_payload)
  );

  cvh_hop_payload #(
      .TRACKERS(TRACKERS)
  ) u_hop_payload (
      .clk        (clk),
      .rst_n      (rst_n),
      .req_atomic (s_req_valid && s_req_ready && (s_req_opcode == `CVH_REQ_ATOMIC)),
      .req_offset (s_req_addr[`CVH_LINE_OFS_W-1:0]),
      .req_atop   (s_req_atop),
      .req_atsize (s_req_atsize),
      .req_operand(s_req_operand),
      .req_compare(s_req_compare),
      .atomic_take(atomic_take),
      .io_payload (io_taken_payload),
      .alloc_valid(alloc_valid),
      .alloc_trk  (alloc_trk),
      .alloc_class(alloc_class),
      .rd_valid   (hop_pay_rd_valid),
      .rd_trk     (hop_pay_rd_trk),
      .rd_data    (hop_pay_rd_data)
  );

  cvh_hop_snpbuf #(
      .TRACKERS(TRACKERS)
  ) u_hop_snpbuf (
      .clk          (clk),
      .rst_n        (rst_n),
      .alloc_valid  (alloc_valid),
      .alloc_trk    (alloc_trk),
      .want         (hop_snp_want),
      .first_valid  (dfirst_valid),
      .first_trk    (dfirst_trk),
      .first_src    (dfirst_src),
      .first_taken  (dfirst_taken),
      .s_dat_valid  (s_dat_valid),
      .s_dat_ready  (s_dat_ready),
      .s_dat_opcode (s_dat_opcode),
      .s_dat_htid   (s_dat_htid),
      .s_dat_src    (s_dat_src),
      .s_dat_beat   (s_dat_beat),
      .s_dat_data   (s_dat_data),
      .s_dat_poison (s_dat_poison),
      .got          (hop_snp_got),
      .rd_valid     (hop_snp_rd_valid),
      .rd_row       (hop_snp_rd_row),
      .rd_data_valid(hop_snp_rd_data_valid),
      .rd_data      (hop_snp_rd_data),
      .rd_poison    (hop_snp_rd_poison),
      .rd_corr      (hop_snp_rd_corr),
      .rd_uncorr    (hop_snp_rd_uncorr)
  );

  cvh_homeop #(
      .TRACKERS(TRACKERS),
      .VICTIMS (VICTIMS)
  ) u_homeop (
      .clk            (clk),
      .rst_n          (rst_n),
      .alloc_valid    (alloc_valid),
      .alloc_trk      (alloc_trk),
      .alloc_opcode   (alloc_opcode),
      .res_valid      (res_valid),
      .res_trk        (res_trk),
      .res_wait       (res_wait_way || res_wait_free || res_wait_recall || res_wait_park),
      .rd_done_valid  (rd_done_valid),
      .rd_done_trk    (rd_done_trk),
      .rsp_done       (trk_rsp_done),
      .trk_txn        (trk_txn),
      .home           (hop_home),
      .hold           (hop_hold),
      .snp_want       (hop_snp_want),
      .snp_got        (hop_snp_got),
      .snp_rd_valid   (hop_snp_rd_valid),
      .snp_rd_row     (hop_snp_rd_row),
      .snp_rd_data    (hop_snp_rd_data),
      .snp_rd_poison  (hop_snp_rd_poison),
      .pay_rd_valid   (hop_pay_rd_valid),
      .pay_rd_trk     (hop_pay_rd_trk),
      .pay_rd_data    (hop_pay_rd_data),
      .lb_hold        (hop_lb_hold),
      .lb_rd_valid    (cp_rd_valid),
      .lb_rd_row      (hop_lb_rd_row),
      .lb_rd_data     (lb_rd_data),
      .lb_rd_poison   (lb_rd_poison),
      .vic_free_valid (vic_free_valid && !egr_vic_free_named),
      .vic_free_idx   (vic_free_idx),
      .vic_claim      (hop_vic_claim),
      .vic_alloc_valid(hop_vic_alloc_valid),
      .vic_alloc_trk  (hop_vic_alloc_trk),
      .vic_done_valid (cp_done_valid),
      .vic_done_idx   (cp_done_vic),
      .vd_busy        (vd_wr_valid),
      .vd_hold        (hop_vd_hold),
      .vd_wr_valid    (cp_wr_valid),
      .vd_wr_row      (cp_wr_row),
      .vd_wr_data     (cp_wr_data),
      .vd_wr_poison   (cp_wr_poison),
      .at_valid       (at_valid),
      .at_ready       (at_ready),
      .at_trk         (at_trk),
      .at_data        (at_data),
      .at_poison      (at_poison),
      .at_sent_valid  (at_sent_valid),
      .at_sent_trk    (at_sent_trk),
      .io_cpl_valid   (io_cpl_valid),
      .io_cpl_ready   (io_cpl_ready),
      .io_cpl_tag     (io_cpl_tag),
      .io_cpl_write   (io_cpl_write),
      .io_cpl_beat    (io_cpl_beat),
      .io_cpl_data    (io_cpl_data),
      .io_cpl_poison  (io_cpl_poison)
  );

  // ==========================================================================
  // Error reports
  // ==========================================================================

  assign err_lb_corr_valid   = (lb_rd_data_valid && lb_rd_corr) || (cp_rd_data_valid && lb_rd_corr)
                               || (hop_snp_rd_data_valid && hop_snp_rd_corr);
  assign err_lb_uncorr_valid = (lb_rd_data_valid && lb_rd_uncorr)
                               || (cp_rd_data_valid && lb_rd_uncorr)
                               || (hop_snp_rd_data_valid && hop_snp_rd_uncorr);
  assign err_vd_corr_valid   = vd_rd_data_valid && vd_rd_corr;
  assign err_vd_uncorr_valid = vd_rd_data_valid && vd_rd_uncorr;

  // One error, no detail but the unit and an optional htid
  function automatic [`CVH_ERR_REP_W-1:0] unit_report;
    input valid;
    input [`CVH_ERR_CLASS_W-1:0] class_code;
    input [`CVH_ERR_UNIT_W-1:0] unit;
    input htid_valid;
    input [`CVH_HTID_W-1:0] htid;
    begin
      unit_report = {
        {`CVH_LA_W{1'b0}},
        1'b0,
        4'd0,
        htid_valid,
        htid,
        8'd0,
        unit,
        4'd1,
        class_code,
        valid
      };
    end
  endfunction

  // A data buffer row with its word, beat and syndrome
  function automatic [`CVH_ERR_REP_W-1:0] db_report;
    input valid;
    input [`CVH_ERR_CLASS_W-1:0] class_code;
    input [`CVH_ERR_UNIT_W-1:0] unit;
    input [`CVH_HTID_W-1:0] htid;
    input beat;
    input [1:0] word;
    input [7:0] syndrome;
    input [`CVH_LA_W-1:0] la;
    begin
      db_report = {la, beat, {2'b00, word}, 1'b1, htid, syndrome, unit, 4'd1, class_code, valid};
    end
  endfunction

  reg  [`CVH_ERR_SLOTS*`CVH_ERR_REP_W-1:0] reports;
  wire [                    `CVH_LB_W-1:0] lb_err_buf;
  wire [                   `CVH_VIC_W-1:0] vd_err_vic;

  assign lb_err_buf = {{(`CVH_LB_W - LB_W) {1'b0}}, lb_rd_err_row[LB_ROW_W-1:1]};
  assign vd_err_vic = {{(`CVH_VIC_W - VIC_W) {1'b0}}, vd_rd_err_row[VD_ROW_W-1:1]};

  always @* begin
    reports = {(`CVH_ERR_SLOTS * `CVH_ERR_REP_W) {1'b0}};
    reports[`CVH_ERR_SLOT_SF_CORR*`CVH_ERR_REP_W+:4*`CVH_ERR_REP_W] = err_sf_reports;
    reports[`CVH_ERR_SLOT_LB_CORR*`CVH_ERR_REP_W+:`CVH_ERR_REP_W] =
        db_report(err_lb_corr_valid, `CVH_ERR_CLASS_DB_CORR, `CVH_ERR_UNIT_LINE_BUFFER,
                  {`CVH_HTID_LB, lb_err_buf}, lb_rd_err_row[0],
                  lb_rd_err_word, lb_rd_err_syndrome, {`CVH_LA_W{1'b0}});
    reports[`CVH_ERR_SLOT_LB_UNCORR*`CVH_ERR_REP_W+:`CVH_ERR_REP_W] =
        db_report(err_lb_uncorr_valid, `CVH_ERR_CLASS_DB_UNCORR, `CVH_ERR_UNIT_LINE_BUFFER,
                  {`CVH_HTID_LB, lb_err_buf}, lb_rd_err_row[0],
                  lb_rd_err_word, lb_rd_err_syndrome, {`CVH_LA_W{1'b0}});
    reports[`CVH_ERR_SLOT_VD_CORR*`CVH_ERR_REP_W+:`CVH_ERR_REP_W] =
        db_report(err_vd_corr_valid, `CVH_ERR_CLASS_DB_CORR, `CVH_ERR_UNIT_VICTIM_DATA,
                  {`CVH_HTID_VIC, vd_err_vic}, vd_rd_err_row[0],
                  vd_rd_err_word, vd_rd_err_syndrome, vd_rd_la);
    reports[`CVH_ERR_SLOT_VD_UNCORR*`CVH_ERR_REP_W+:`CVH_ERR_REP_W] =
        db_report(err_vd_uncorr_valid, `CVH_ERR_CLASS_DB_UNCORR, `CVH_ERR_UNIT_VICTIM_DATA,
                  {`CVH_HTID_VIC, vd_err_vic}, vd_rd_err_row[0],
                  vd_rd_err_word, vd_rd_err_syndrome, vd_rd_la);
    reports[`CVH_ERR_SLOT_MEM_READ*`CVH_ERR_REP_W+:`CVH_ERR_REP_W] = err_mem_read_report;
    reports[`CVH_ERR_SLOT_MEM_WRITE*`CVH_ERR_REP_W+:`CVH_ERR_REP_W] = err_mem_write_report;
    reports[`CVH_ERR_SLOT_TIMEOUT*`CVH_ERR_REP_W+:`CVH_ERR_REP_W] =
        unit_report(err_timeout_valid, `CVH_ERR_CLASS_TIMEOUT, `CVH_ERR_UNIT_TRACKER, 1'b1,
                    err_timeout_htid);
    reports[`CVH_ERR_SLOT_TIMEOUT*`CVH_ERR_REP_W+REP_SYNDROME_LSB+:8] = {2'b00, err_timeout_wait};
    reports[`CVH_ERR_SLOT_INGRESS*`CVH_ERR_REP_W+:`CVH_ERR_REP_W] =
        unit_report(err_ingress_proto_valid, `CVH_ERR_CLASS_PROTO, `CVH_ERR_UNIT_INGRESS, 1'b0, {`CVH_HTID_W{1'b0}});
    reports[`CVH_ERR_SLOT_INGRESS*`CVH_ERR_REP_W+REP_SYNDROME_LSB+:8] = {4'd0, err_ingress_proto_code};
    reports[`CVH_ERR_SLOT_RSP_SNOOP*`CVH_ERR_REP_W+:`CVH_ERR_REP_W] =
        unit_report(err_snoop_proto_count != 2'd0, `CVH_ERR_CLASS_PROTO, `CVH_ERR_UNIT_RSP_INTAKE,
                    err_snoop_proto_named, err_snoop_proto_htid);
    reports[`CVH_ERR_SLOT_RSP_SNOOP*`CVH_ERR_REP_W+`CVH_ERR_REP_COUNT_LSB+:`CVH_ERR_REP_COUNT_W] =
        {2'b00, err_snoop_proto_count};
    reports[`CVH_ERR_SLOT_RSP_SNOOP*`CVH_ERR_REP_W+REP_SYNDROME_LSB+:8] = {4'd0, err_snoop_proto_code};
    reports[`CVH_ERR_SLOT_RSP_TRK*`CVH_ERR_REP_W+:`CVH_ERR_REP_W] =
        unit_report(err_tracker_proto_valid, `CVH_ERR_CLASS_PROTO,
                    err_tracker_proto_data ? `CVH_ERR_UNIT_DAT_INTAKE : `CVH_ERR_UNIT_RSP_INTAKE, 1'b1,
                    err_tracker_proto_htid);
    reports[`CVH_ERR_SLOT_RSP_TRK*`CVH_ERR_REP_W+`CVH_ERR_REP_COUNT_LSB+:`CVH_ERR_REP_COUNT_W] =
        {2'b00, err_tracker_proto_count};
    reports[`CVH_ERR_SLOT_RSP_TRK*`CVH_ERR_REP_W+REP_SYNDROME_LSB+:8] = {4'd0, err_tracker_proto_code};
    reports[`CVH_ERR_SLOT_DAT*`CVH_ERR_REP_W+:`CVH_ERR_REP_W] =
        unit_report(err_victim_proto_valid, `CVH_ERR_CLASS_PROTO, `CVH_ERR_UNIT_DAT_INTAKE, 1'b1,
                    err_victim_proto_htid);
    reports[`CVH_ERR_SLOT_DAT*`CVH_ERR_REP_W+REP_SYNDROME_LSB+:8] = {4'd0, err_victim_proto_code};
    reports[`CVH_ERR_SLOT_RSP_VIC*`CVH_ERR_REP_W+:`CVH_ERR_REP_W] =
        unit_report(err_recall_proto_count != 2'd0, `CVH_ERR_CLASS_PROTO, `CVH_ERR_UNIT_RSP_INTAKE, 1'b1,
                    err_recall_proto_htid);
    reports[`CVH_ERR_SLOT_RSP_VIC*`CVH_ERR_REP_W+`CVH_ERR_REP_COUNT_LSB+:`CVH_ERR_REP_COUNT_W] =
        {2'b00, err_recall_proto_count};
    reports[`CVH_ERR_SLOT_RSP_VIC*`CVH_ERR_REP_W+REP_SYNDROME_LSB+:8] = 8'd5;
  end

  assign err_reports = reports;

  // ==========================================================================
  // Injection done and recovery status
  // ==========================================================================

  assign inj_done          = sf_inj_done || lb_inj_done || vd_inj_done;
  assign status_recovering = rcv_recovering;

endmodule
