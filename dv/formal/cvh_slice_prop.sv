// ============================================================================
// cvh_slice_prop.sv
// Slice hazard and ownership proof with two cores
// ============================================================================
`include "cvh_defs.vh"
`include "cvh_regs.vh"

module cvh_slice_prop #(
    parameter SF_SETS   = 8,
    parameter TRACKERS  = 8,
    parameter VICTIMS   = 16,
    parameter MEM_READS = 8,
    parameter LINES     = 2
) (
    input logic clk,
    input logic rst_n,

    // Choices of the cores
    input logic                     req_go,
    input logic                     req_core,
    input logic [$clog2(LINES)-1:0] req_line,
    input logic [              2:0] req_op,
    input logic [              1:0] ans_go,
    input logic [              1:0] ans_core,
    input logic [2*$clog2(LINES)-1:0] ans_line,
    input logic [              1:0] ans_ack,
    input logic                     dat_go,
    input logic                     dat_core,
    input logic [$clog2(LINES)-1:0] dat_line,
    input logic                     dat_wdata,
    input logic                     drop_go,
    input logic                     store_go,
    input logic                     side_core,
    input logic [$clog2(LINES)-1:0] side_line,
    input logic                     snp_accept,
    input logic                     rsp_accept,
    input logic                     mdat_accept,

    // Choices of the memory
    input logic       ar_accept,
    input logic       r_go,
    input logic [2:0] r_pick,
    input logic [1:0] r_resp,
    input logic       aw_accept,
    input logic       w_accept,
    input logic       b_go,
    input logic       b_error
);

  localparam LA_W = `CVH_LA_W;
  localparam CORE_W = `CVH_CORE_W;
  localparam HTID_W = `CVH_HTID_W;
  localparam LINE_W = $clog2(LINES);
  localparam SET_W = $clog2(SF_SETS);
  localparam LB_IDS = 8;
  localparam AW_SLOTS = 4;

  // Core copy states
  localparam [2:0] ST_I = 3'd0;
  localparam [2:0] ST_S = 3'd1;
  localparam [2:0] ST_E = 3'd2;
  localparam [2:0] ST_M = 3'd3;
  localparam [2:0] ST_O = 3'd4;

  // Request choices
  localparam [2:0] OP_RS = 3'd0;
  localparam [2:0] OP_RU = 3'd1;
  localparam [2:0] OP_MU = 3'd2;
  localparam [2:0] OP_WB = 3'd3;
  localparam [2:0] OP_EV = 3'd4;

  // ==========================================================================
  // Lines
  // ==========================================================================

  // Line l sits in set 0 with tag l, so every line shares one set and bank.
  // Bits 2:0 are the fold of the rest, which places the line in slice 0.
  function automatic logic [LA_W-1:0] line_la(input int l);
    logic [LA_W-1:0] la;
    logic [     2:0] fold;
    la   = '0;
    la[3+SET_W+:8] = 8'(l);
    fold = 3'd0;
    for (int g = 0; g < 13; g++) fold = fold ^ la[3*g+3+:3];
    la[2:0] = fold;
    return la;
  endfunction

  function automatic logic [`CVH_PA_W-1:0] line_pa(input int l);
    return {line_la(l), 6'd0};
  endfunction

  // ==========================================================================
  // Slice
  // ==========================================================================

  logic                                     s_req_valid;
  logic                                     s_req_ready;
  logic [                `CVH_REQ_OP_W-1:0] s_req_opcode;
  logic [                    `CVH_PA_W-1:0] s_req_addr;
  logic [                  `CVH_CORE_W-1:0] s_req_src;
  logic [                   `CVH_TXN_W-1:0] s_req_txn;
  logic                                     s_req_resv;
  logic [             `CVH_REQ_CLASSES-1:0] s_req_crd;
  logic                                     s_rsp_valid;
  logic                                     s_rsp_ready;
  logic [               `CVH_RSP_SLOTS-1:0] s_rsp_slot_valid;
  logic [ `CVH_RSP_SLOTS*`CVH_RSP_OP_W-1:0] s_rsp_opcode;
  logic [   `CVH_RSP_SLOTS*`CVH_HTID_W-1:0] s_rsp_htid;
  logic [   `CVH_RSP_SLOTS*`CVH_CORE_W-1:0] s_rsp_src;
  logic                                     s_rsp_crd;
  logic                                     s_dat_valid;
  logic                                     s_dat_ready;
  logic [               `CVH_SDAT_OP_W-1:0] s_dat_opcode;
  logic [                  `CVH_HTID_W-1:0] s_dat_htid;
  logic [                  `CVH_CORE_W-1:0] s_dat_src;
  logic [                    `CVH_PA_W-1:0] s_dat_addr;
  logic                                     s_dat_dirty;
  logic                                     s_dat_beat;
  logic                                     s_dat_crd;
  logic                                     m_snp_valid;
  logic                                     m_snp_ready;
  logic [                `CVH_SNP_OP_W-1:0] m_snp_opcode;
  logic [                    `CVH_PA_W-1:0] m_snp_addr;
  logic [                   `CVH_CORES-1:0] m_snp_targets;
  logic [                  `CVH_HTID_W-1:0] m_snp_htid;
  logic [                  `CVH_CORE_W-1:0] m_snp_fwd_core;
  logic [                   `CVH_TXN_W-1:0] m_snp_fwd_txn;
  logic                                     m_rsp_valid;
  logic                                     m_rsp_ready;
  logic [               `CVH_MRSP_OP_W-1:0] m_rsp_opcode;
  logic [                  `CVH_CORE_W-1:0] m_rsp_tgt;
  logic [                   `CVH_TXN_W-1:0] m_rsp_txn;
  logic [                  `CVH_HTID_W-1:0] m_rsp_htid;
  logic                                     m_rsp_dirty;
  logic [                 `CVH_CLASS_W-1:0] m_rsp_class;
  logic                                     m_dat_valid;
  logic                                     m_dat_ready;
  logic [               `CVH_MDAT_OP_W-1:0] m_dat_opcode;
  logic [                  `CVH_CORE_W-1:0] m_dat_tgt;
  logic [                   `CVH_TXN_W-1:0] m_dat_txn;
  logic [                  `CVH_HTID_W-1:0] m_dat_htid;
  logic [                `CVH_GSTATE_W-1:0] m_dat_state;
  logic                                     m_dat_beat;
  logic [                  `CVH_DATA_W-1:0] m_dat_data;
  logic                                     m_dat_poison;
  logic                                     m_axi_awvalid;
  logic                                     m_axi_awready;
  logic [                `CVH_AXI_ID_W-1:0] m_axi_awid;
  logic [                    `CVH_PA_W-1:0] m_axi_awaddr;
  logic [                              7:0] m_axi_awlen;
  logic [                              2:0] m_axi_awsize;
  logic [                              1:0] m_axi_awburst;
  logic                                     m_axi_wvalid;
  logic                                     m_axi_wready;
  logic [                  `CVH_DATA_W-1:0] m_axi_wdata;
  logic [                  `CVH_STRB_W-1:0] m_axi_wstrb;
  logic                                     m_axi_wlast;
  logic                                     m_axi_wuser;
  logic                                     m_axi_bvalid;
  logic                                     m_axi_bready;
  logic [                `CVH_AXI_ID_W-1:0] m_axi_bid;
  logic [                              1:0] m_axi_bresp;
  logic                                     m_axi_arvalid;
  logic                                     m_axi_arready;
  logic [                `CVH_AXI_ID_W-1:0] m_axi_arid;
  logic [                    `CVH_PA_W-1:0] m_axi_araddr;
  logic [                              7:0] m_axi_arlen;
  logic [                              2:0] m_axi_arsize;
  logic [                              1:0] m_axi_arburst;
  logic                                     m_axi_rvalid;
  logic                                     m_axi_rready;
  logic [                `CVH_AXI_ID_W-1:0] m_axi_rid;
  logic [                              1:0] m_axi_rresp;
  logic                                     m_axi_rlast;
  logic                                     io_req_ready;
  logic                                     io_cpl_valid;
  logic [                 `CVH_IO_TAG_W-1:0] io_cpl_tag;
  logic                                     io_cpl_write;
  logic                                     io_cpl_beat;
  logic [                  `CVH_DATA_W-1:0] io_cpl_data;
  logic                                     io_cpl_poison;
  logic                                     inj_done;
  logic [`CVH_ERR_SLOTS*`CVH_ERR_REP_W-1:0] err_reports;
  logic                                     status_recovering;
  logic                                     status_poison_all;
  logic [                              3:0] status_flt_used;

  cvh_slice #(
      .SF_SETS  (SF_SETS),
      .MEM_READS(MEM_READS),
      .TRACKERS (TRACKERS),
      .VICTIMS  (VICTIMS)
  ) u_slice (
      .clk               (clk),
      .rst_n             (rst_n),
      .slice_id          (3'd0),
      .s_req_valid       (s_req_valid),
      .s_req_ready       (s_req_ready),
      .s_req_opcode      (s_req_opcode),
      .s_req_addr        (s_req_addr),
      .s_req_src         (s_req_src),
      .s_req_txn         (s_req_txn),
      .s_req_resv        (s_req_resv),
      .s_req_atop        (3'd0),
      .s_req_atsize      (1'b0),
      .s_req_operand     (64'd0),
      .s_req_compare     (64'd0),
      .s_req_crd         (s_req_crd),
      .s_rsp_valid       (s_rsp_valid),
      .s_rsp_ready       (s_rsp_ready),
      .s_rsp_slot_valid  (s_rsp_slot_valid),
      .s_rsp_opcode      (s_rsp_opcode),
      .s_rsp_htid        (s_rsp_htid),
      .s_rsp_src         (s_rsp_src),
      .s_rsp_crd         (s_rsp_crd),
      .s_dat_valid       (s_dat_valid),
      .s_dat_ready       (s_dat_ready),
      .s_dat_opcode      (s_dat_opcode),
      .s_dat_htid        (s_dat_htid),
      .s_dat_src         (s_dat_src),
      .s_dat_addr        (s_dat_addr),
      .s_dat_dirty       (s_dat_dirty),
      .s_dat_beat        (s_dat_beat),
      .s_dat_data        ({`CVH_DATA_W{1'b0}}),
      .s_dat_poison      (1'b0),
      .s_dat_crd         (s_dat_crd),
      .m_snp_valid       (m_snp_valid),
      .m_snp_ready       (m_snp_ready),
      .m_snp_opcode      (m_snp_opcode),
      .m_snp_addr        (m_snp_addr),
      .m_snp_targets     (m_snp_targets),
      .m_snp_htid        (m_snp_htid),
      .m_snp_fwd_core    (m_snp_fwd_core),
      .m_snp_fwd_txn     (m_snp_fwd_txn),
      .m_rsp_valid       (m_rsp_valid),
      .m_rsp_ready       (m_rsp_ready),
      .m_rsp_opcode      (m_rsp_opcode),
      .m_rsp_tgt         (m_rsp_tgt),
      .m_rsp_txn         (m_rsp_txn),
      .m_rsp_htid        (m_rsp_htid),
      .m_rsp_dirty       (m_rsp_dirty),
      .m_rsp_class       (m_rsp_class),
      .m_dat_valid       (m_dat_valid),
      .m_dat_ready       (m_dat_ready),
      .m_dat_opcode      (m_dat_opcode),
      .m_dat_tgt         (m_dat_tgt),
      .m_dat_txn         (m_dat_txn),
      .m_dat_htid        (m_dat_htid),
      .m_dat_state       (m_dat_state),
      .m_dat_beat        (m_dat_beat),
      .m_dat_data        (m_dat_data),
      .m_dat_poison      (m_dat_poison),
      .m_axi_awvalid     (m_axi_awvalid),
      .m_axi_awready     (m_axi_awready),
      .m_axi_awid        (m_axi_awid),
      .m_axi_awaddr      (m_axi_awaddr),
      .m_axi_awlen       (m_axi_awlen),
      .m_axi_awsize      (m_axi_awsize),
      .m_axi_awburst     (m_axi_awburst),
      .m_axi_wvalid      (m_axi_wvalid),
      .m_axi_wready      (m_axi_wready),
      .m_axi_wdata       (m_axi_wdata),
      .m_axi_wstrb       (m_axi_wstrb),
      .m_axi_wlast       (m_axi_wlast),
      .m_axi_wuser       (m_axi_wuser),
      .m_axi_bvalid      (m_axi_bvalid),
      .m_axi_bready      (m_axi_bready),
      .m_axi_bid         (m_axi_bid),
      .m_axi_bresp       (m_axi_bresp),
      .m_axi_arvalid     (m_axi_arvalid),
      .m_axi_arready     (m_axi_arready),
      .m_axi_arid        (m_axi_arid),
      .m_axi_araddr      (m_axi_araddr),
      .m_axi_arlen       (m_axi_arlen),
      .m_axi_arsize      (m_axi_arsize),
      .m_axi_arburst     (m_axi_arburst),
      .m_axi_rvalid      (m_axi_rvalid),
      .m_axi_rready      (m_axi_rready),
      .m_axi_rid         (m_axi_rid),
      .m_axi_rdata       ({`CVH_DATA_W{1'b0}}),
      .m_axi_rresp       (m_axi_rresp),
      .m_axi_rlast       (m_axi_rlast),
      .io_req_valid      (1'b0),
      .io_req_ready      (io_req_ready),
      .io_req_write      (1'b0),
      .io_req_la         ({`CVH_LA_W{1'b0}}),
      .io_req_tag        ({`CVH_IO_TAG_W{1'b0}}),
      .io_req_strb       ({`CVH_LINE_STRB_W{1'b0}}),
      .io_req_data       ({`CVH_LINE_W{1'b0}}),
      .io_cpl_valid      (io_cpl_valid),
      .io_cpl_ready      (1'b1),
      .io_cpl_tag        (io_cpl_tag),
      .io_cpl_write      (io_cpl_write),
      .io_cpl_beat       (io_cpl_beat),
      .io_cpl_data       (io_cpl_data),
      .io_cpl_poison     (io_cpl_poison),
      .ctrl_scrub_en     (1'b0),
      .ctrl_scrub_rate   ({`CVH_SCRUB_RATE_RATE_W{1'b0}}),
      .ctrl_mem_retry    (`CVH_MEM_RETRY_COUNT_W'(1)),
      .ctrl_timeout_en   (1'b0),
      .ctrl_timeout_limit({`CVH_TIMEOUT_LIMIT_W{1'b0}}),
      .inj_arm           (1'b0),
      .inj_target        ({`CVH_INJ_CTRL_TARGET_W{1'b0}}),
      .inj_double        (1'b0),
      .inj_repeat        (1'b0),
      .inj_random        (1'b0),
      .inj_interval      ({`CVH_INJ_INTERVAL_N_W{1'b0}}),
      .inj_bit           ({`CVH_INJ_POS_BIT_W{1'b0}}),
      .inj_word          ({`CVH_INJ_POS_WORD_W{1'b0}}),
      .inj_done          (inj_done),
      .err_reports       (err_reports),
      .status_recovering (status_recovering),
      .status_poison_all (status_poison_all),
      .status_flt_used   (status_flt_used)
  );

  // ==========================================================================
  // Ownership checker
  // ==========================================================================

  cvh_owner_chk #(
      .SF_SETS  (SF_SETS),
      .TRACKERS (TRACKERS),
      .VICTIMS  (VICTIMS),
      .LINE_BUFS(TRACKERS),
      .ACKS     (16)
  ) u_owner_chk (
      .clk             (clk),
      .rst_n           (rst_n),
      .trk_live        (u_slice.u_tracker.live),
      .trk_chain       (u_slice.u_tracker.u_entry.chain_reg),
      .trk_wack        (u_slice.u_tracker.u_entry.wack_reg),
      .trk_wlb         (u_slice.u_tracker.u_entry.wlb_reg),
      .trk_wvic        (u_slice.u_tracker.u_entry.wvic_reg),
      .trk_resolved    (u_slice.u_tracker.u_flow.resolved_reg),
      .trk_la          (u_slice.trk_la),
      .ack_valid       (u_slice.u_tracker.u_ack.valid_reg),
      .ack_la          (u_slice.u_tracker.u_ack.la_reg),
      .lb_det          (u_slice.lb_held),
      .lb_la           (u_slice.lb_la),
      .vic_recalling   (u_slice.vic_recalling),
      .vic_la          (u_slice.vic_la),
      .rcv_state       (u_slice.u_recover.state_reg),
      .rcv_set         (u_slice.u_recover.active_set_reg),
      .sf_lookup       (u_slice.u_sf.p4_lookup),
      .sf_write_new    (u_slice.u_sf.p4_write_new),
      .sf_op           (u_slice.u_sf.p4_op_reg),
      .sf_src          (u_slice.u_sf.p4_src_reg),
      .sf_new_state    (u_slice.u_sf.p4_new_entry[`CVH_LA_W-3-SET_W+:`CVH_STATE_W]),
      .sf_new_presence (u_slice.u_sf.p4_new_entry[`CVH_LA_W-3-SET_W+`CVH_STATE_W+:`CVH_CORES]),
      .msg_sent_valid  (u_slice.msg_sent_valid),
      .msg_sent_trk    (u_slice.msg_sent_trk),
      .fg_sent_valid   (u_slice.fg_sent_valid),
      .fg_sent_trk     (u_slice.fg_sent_trk),
      .m_snp_valid     (m_snp_valid),
      .m_snp_ready     (m_snp_ready),
      .m_snp_opcode    (m_snp_opcode),
      .m_snp_la        (m_snp_addr[`CVH_PA_W-1:`CVH_LINE_OFS_W]),
      .m_snp_targets   (m_snp_targets),
      .m_snp_htid      (m_snp_htid),
      .m_rsp_valid     (m_rsp_valid),
      .m_rsp_ready     (m_rsp_ready),
      .m_rsp_opcode    (m_rsp_opcode),
      .m_rsp_tgt       (m_rsp_tgt),
      .m_rsp_txn       (m_rsp_txn),
      .m_dat_valid     (m_dat_valid),
      .m_dat_ready     (m_dat_ready),
      .m_dat_opcode    (m_dat_opcode),
      .m_dat_tgt       (m_dat_tgt),
      .m_dat_txn       (m_dat_txn),
      .m_dat_htid      (m_dat_htid),
      .m_dat_state     (m_dat_state),
      .m_dat_beat      (m_dat_beat),
      .s_rsp_valid     (s_rsp_valid),
      .s_rsp_ready     (s_rsp_ready),
      .s_rsp_slot_valid(s_rsp_slot_valid),
      .s_rsp_opcode    (s_rsp_opcode),
      .s_rsp_htid      (s_rsp_htid),
      .s_rsp_src       (s_rsp_src),
      .s_dat_valid     (s_dat_valid),
      .s_dat_ready     (s_dat_ready),
      .s_dat_opcode    (s_dat_opcode),
      .s_dat_htid      (s_dat_htid),
      .s_dat_src       (s_dat_src),
      .s_dat_beat      (s_dat_beat)
  );

  // ==========================================================================
  // Reset
  // ==========================================================================

  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
    else assume (rst_n);
  end

  // ==========================================================================
  // Core model state
  // ==========================================================================

  // Per core and line: copy state, the one request in flight, the CompAck
  // owed, the WriteBack buffer, the WriteData owed and the snoop waiting
  logic [1:0][LINES-1:0][2:0]    st_reg;
  logic [1:0][LINES-1:0]         rq_reg;
  logic [1:0][LINES-1:0]         rq_sent_reg;
  logic [1:0][LINES-1:0][2:0]    rq_op_reg;
  logic [1:0][LINES-1:0]         rq_grant_reg;
  logic [1:0][LINES-1:0]         rq_beat_reg;
  logic [1:0][LINES-1:0]         ack_reg;
  logic [1:0][LINES-1:0][HTID_W-1:0] ack_htid_reg;
  logic [1:0][LINES-1:0]         wb_copy_reg;
  logic [1:0][LINES-1:0]         wb_dirty_reg;
  logic [1:0][LINES-1:0]         wd_reg;
  logic [1:0][LINES-1:0][HTID_W-1:0] wd_htid_reg;
  logic [1:0][LINES-1:0]         snp_reg;
  logic [1:0][LINES-1:0][`CVH_SNP_OP_W-1:0] snp_op_reg;
  logic [1:0][LINES-1:0][HTID_W-1:0] snp_htid_reg;
  logic [1:0][LINES-1:0]         snp_fwd_reg;

  // Credits held by the cores together, and the PCrdGrants of each core and
  // class not yet used
  logic [2:0][3:0] crd_req_reg;
  logic [1:0][1:0][3:0] pcrd_reg;
  logic [3:0] crd_rsp_reg;
  logic [3:0] crd_dat_reg;

  function automatic logic holds(input logic [2:0] st, input logic wb);
    return st != ST_I || wb;
  endfunction

  function automatic logic dirty(input logic [2:0] st, input logic wb);
    return st == ST_M || st == ST_O || wb;
  endfunction

  function automatic logic snp_invalidates(input logic [`CVH_SNP_OP_W-1:0] op);
    return op == `CVH_SNP_UNIQUE_FWD || op == `CVH_SNP_INVALIDATE || op == `CVH_SNP_UNIQUE
           || op == `CVH_SNP_RECALL || op == `CVH_SNP_INV_SET;
  endfunction

  // A snoop whose answer carries the line goes on s_dat
  function automatic logic snp_data(input logic [`CVH_SNP_OP_W-1:0] op, input logic [2:0] st,
                                    input logic wb);
    return ((op == `CVH_SNP_UNIQUE || op == `CVH_SNP_COPY) && holds(st, wb))
           || (op == `CVH_SNP_RECALL && dirty(st, wb));
  endfunction

  // Snoop answers and data messages of this cycle
  logic [1:0]             slot_ok;
  logic [1:0]             slot_c;
  logic [1:0][LINE_W-1:0] slot_l;
  logic                   sd_start;

  // ==========================================================================
  // Request channel
  // ==========================================================================

  logic [1:0] req_class;
  logic       req_legal;
  logic [2:0] req_st;

  always_comb begin
    req_class = (req_op == OP_WB || req_op == OP_EV) ? `CVH_CLASS_WREVICT : `CVH_CLASS_READ;
    req_st    = st_reg[req_core][req_line];
    case (req_op)
      OP_RS:   req_legal = req_st == ST_I;
      OP_RU:   req_legal = req_st == ST_I || req_st == ST_S || req_st == ST_O;
      OP_MU:   req_legal = req_st == ST_S || req_st == ST_O;
      OP_WB:   req_legal = req_st == ST_M || req_st == ST_O;
      OP_EV:   req_legal = req_st == ST_S || req_st == ST_E;
      default: req_legal = 1'b0;
    endcase

    // A retried request goes again as it was. A core answers a snoop and
    // sends a request of the same line in different cycles, so that the
    // model applies the two in order.
    if ((slot_ok[0] && !ans_ack[0] && slot_c[0] == req_core && slot_l[0] == req_line)
        || (slot_ok[1] && !ans_ack[1] && slot_c[1] == req_core && slot_l[1] == req_line)
        || (sd_start && !dat_wdata && dat_core == req_core && dat_line == req_line)) begin
      req_legal = 1'b0;
    end else if (rq_reg[req_core][req_line]) begin
      req_legal = !rq_sent_reg[req_core][req_line] && rq_op_reg[req_core][req_line] == req_op;
    end else if (ack_reg[req_core][req_line] || wd_reg[req_core][req_line]
                 || wb_copy_reg[req_core][req_line]) begin
      req_legal = 1'b0;
    end
  end

  assign s_req_valid  = started && req_go && req_legal && crd_req_reg[req_class] != 4'd0;
  assign s_req_opcode = {1'b0, req_op};
  assign s_req_addr   = line_pa(int'(req_line));
  assign s_req_src    = CORE_W'(req_core);
  assign s_req_txn    = `CVH_TXN_W'(req_line);

  // A core's next request of a class after a PCrdGrant uses the reservation
  assign s_req_resv   = pcrd_reg[req_core][req_class[0]] != 4'd0;

  // ==========================================================================
  // Response channel
  // ==========================================================================

  // Slot j answers a snoop or sends a CompAck of one core and line
  logic [1:0][1:0]  slot_op;
  logic [1:0][HTID_W-1:0] slot_htid;

  always_comb begin
    for (int j = 0; j < 2; j++) begin
      slot_c[j] = ans_core[j];
      slot_l[j] = ans_line[j*LINE_W+:LINE_W];
      if (ans_ack[j]) begin
        slot_ok[j]   = ans_go[j] && ack_reg[slot_c[j]][slot_l[j]];
        slot_op[j]   = `CVH_RSP_COMP_ACK;
        slot_htid[j] = ack_htid_reg[slot_c[j]][slot_l[j]];
      end else begin
        slot_ok[j] = ans_go[j] && snp_reg[slot_c[j]][slot_l[j]]
                     && !snp_data(snp_op_reg[slot_c[j]][slot_l[j]], st_reg[slot_c[j]][slot_l[j]],
                                  wb_copy_reg[slot_c[j]][slot_l[j]]);
        slot_op[j] = (snp_fwd_reg[slot_c[j]][slot_l[j]]
                      && holds(st_reg[slot_c[j]][slot_l[j]], wb_copy_reg[slot_c[j]][slot_l[j]]))
                     ? `CVH_RSP_SNP_FWDED : `CVH_RSP_SNP_RESP;
        slot_htid[j] = snp_htid_reg[slot_c[j]][slot_l[j]];
      end
    end

    // Each message goes once
    if (slot_ok[0] && slot_c[0] == slot_c[1] && slot_l[0] == slot_l[1] && ans_ack[0] == ans_ack[1]) begin
      slot_ok[1] = 1'b0;
    end
    if (crd_rsp_reg == 4'd0) slot_ok = 2'b00;
  end

  assign s_rsp_valid      = started && slot_ok != 2'b00;
  assign s_rsp_slot_valid = slot_ok;
  assign s_rsp_opcode     = {slot_op[1], slot_op[0]};
  assign s_rsp_htid       = {slot_htid[1], slot_htid[0]};
  assign s_rsp_src        = {CORE_W'(slot_c[1]), CORE_W'(slot_c[0])};

  wire [1:0] slot_take = s_rsp_valid && s_rsp_ready ? slot_ok : 2'b00;

  // ==========================================================================
  // Data channel
  // ==========================================================================

  // WriteData or SnpRespData, two beats with the header held
  logic              sd_busy_reg;
  logic              sd_core_reg;
  logic [LINE_W-1:0] sd_line_reg;
  logic              sd_wdata_reg;
  logic              sd_dirty_reg;
  logic [HTID_W-1:0] sd_htid_reg;

  always_comb begin
    if (dat_wdata) begin
      sd_start = wd_reg[dat_core][dat_line];
    end else begin
      sd_start = snp_reg[dat_core][dat_line]
                 && snp_data(snp_op_reg[dat_core][dat_line], st_reg[dat_core][dat_line],
                             wb_copy_reg[dat_core][dat_line]);
    end
    sd_start = started && dat_go && !sd_busy_reg && crd_dat_reg != 4'd0 && sd_start;
  end

  assign s_dat_valid  = sd_start || (sd_busy_reg && dat_go);
  assign s_dat_beat   = sd_busy_reg;
  assign s_dat_opcode = (sd_busy_reg ? sd_wdata_reg : dat_wdata) ? `CVH_SDAT_WRITE_DATA
                                                                 : `CVH_SDAT_SNP_DATA;
  assign s_dat_src    = CORE_W'(sd_busy_reg ? sd_core_reg : dat_core);
  assign s_dat_addr   = line_pa(int'(sd_busy_reg ? sd_line_reg : dat_line));
  assign s_dat_htid   = sd_busy_reg ? sd_htid_reg :
                        dat_wdata ? wd_htid_reg[dat_core][dat_line] : snp_htid_reg[dat_core][dat_line];
  assign s_dat_dirty  = sd_busy_reg ? sd_dirty_reg
                                    : dirty(st_reg[dat_core][dat_line], wb_copy_reg[dat_core][dat_line]);

  // ==========================================================================
  // Home messages
  // ==========================================================================

  wire            rsp_take = m_rsp_valid && m_rsp_ready;
  wire            mdat_take = m_dat_valid && m_dat_ready;
  wire            snp_take = m_snp_valid && m_snp_ready;
  wire            rsp_core = m_rsp_tgt[0];
  wire [LINE_W-1:0] rsp_line = m_rsp_txn[LINE_W-1:0];
  wire            mdat_core = m_dat_tgt[0];
  wire [LINE_W-1:0] mdat_line = m_dat_txn[LINE_W-1:0];

  logic              snp_line_ok;
  logic [LINE_W-1:0] snp_line;
  always_comb begin
    snp_line_ok = 1'b0;
    snp_line    = '0;
    for (int l = 0; l < LINES; l++) begin
      if (m_snp_addr == line_pa(l)) begin
        snp_line_ok = 1'b1;
        snp_line    = LINE_W'(l);
      end
    end
  end

  // The crossbar holds a snoop back while a target core still has one
  // waiting for the same line
  assign m_snp_ready = snp_accept && !(m_snp_targets[0] && snp_reg[0][snp_line])
                       && !(m_snp_targets[1] && snp_reg[1][snp_line]);
  assign m_rsp_ready = rsp_accept;
  assign m_dat_ready = mdat_accept;

  // ==========================================================================
  // Core model update
  // ==========================================================================

  always_ff @(posedge clk) begin
    logic c;
    logic f;
    logic [LINE_W-1:0] l;
    if (!rst_n) begin
      st_reg       <= '0;
      rq_reg       <= '0;
      rq_sent_reg  <= '0;
      rq_op_reg    <= '0;
      rq_grant_reg <= '0;
      rq_beat_reg  <= '0;
      ack_reg      <= '0;
      ack_htid_reg <= '0;
      wb_copy_reg  <= '0;
      wb_dirty_reg <= '0;
      wd_reg       <= '0;
      wd_htid_reg  <= '0;
      snp_reg      <= '0;
      snp_op_reg   <= '0;
      snp_htid_reg <= '0;
      snp_fwd_reg  <= '0;
      sd_busy_reg  <= 1'b0;
      sd_core_reg  <= 1'b0;
      sd_line_reg  <= '0;
      sd_wdata_reg <= 1'b0;
      sd_dirty_reg <= 1'b0;
      sd_htid_reg  <= '0;
    end else begin
      // Silent drop of a clean copy and a store into an exclusive one
      if (drop_go && !rq_reg[side_core][side_line] && !snp_reg[side_core][side_line]
          && (st_reg[side_core][side_line] == ST_S || st_reg[side_core][side_line] == ST_E)) begin
        st_reg[side_core][side_line] <= ST_I;
      end else if (store_go && st_reg[side_core][side_line] == ST_E) begin
        st_reg[side_core][side_line] <= ST_M;
      end

      // Request sent
      if (s_req_valid && s_req_ready) begin
        rq_reg[req_core][req_line]       <= 1'b1;
        rq_sent_reg[req_core][req_line]  <= 1'b1;
        rq_op_reg[req_core][req_line]    <= req_op;
        rq_grant_reg[req_core][req_line] <= 1'b0;
        rq_beat_reg[req_core][req_line]  <= 1'b0;
        if (req_op == OP_WB && !rq_reg[req_core][req_line]) begin
          wb_copy_reg[req_core][req_line]  <= 1'b1;
          wb_dirty_reg[req_core][req_line] <= 1'b1;
          st_reg[req_core][req_line]       <= ST_I;
        end
        if (req_op == OP_EV) st_reg[req_core][req_line] <= ST_I;
      end

      // Messages from the home
      if (rsp_take) begin
        case (m_rsp_opcode)
          `CVH_MRSP_GRANT: rq_grant_reg[rsp_core][rsp_line] <= 1'b1;
          `CVH_MRSP_COMP_UPG: begin
            rq_reg[rsp_core][rsp_line]       <= 1'b0;
            st_reg[rsp_core][rsp_line]       <= m_rsp_dirty ? ST_M : ST_E;
            ack_reg[rsp_core][rsp_line]      <= 1'b1;
            ack_htid_reg[rsp_core][rsp_line] <= m_rsp_htid;
          end
          `CVH_MRSP_COMP: begin
            rq_reg[rsp_core][rsp_line]      <= 1'b0;
            wb_copy_reg[rsp_core][rsp_line] <= 1'b0;
          end
          `CVH_MRSP_WDATA_GO: begin
            wd_reg[rsp_core][rsp_line]      <= 1'b1;
            wd_htid_reg[rsp_core][rsp_line] <= m_rsp_htid;
          end
          `CVH_MRSP_RETRY_ACK: rq_sent_reg[rsp_core][rsp_line] <= 1'b0;
          default: ;
        endcase
      end
      if (mdat_take && m_dat_opcode == `CVH_MDAT_COMP_DATA) begin
        rq_beat_reg[mdat_core][mdat_line] <= !m_dat_beat;
        if (m_dat_beat) begin
          rq_reg[mdat_core][mdat_line]       <= 1'b0;
          st_reg[mdat_core][mdat_line]       <= m_dat_state == `CVH_GSTATE_M ? ST_M :
                                                m_dat_state == `CVH_GSTATE_E ? ST_E : ST_S;
          ack_reg[mdat_core][mdat_line]      <= 1'b1;
          ack_htid_reg[mdat_core][mdat_line] <= m_dat_htid;
        end
      end

      // Snoops taken by their targets
      if (snp_take) begin
        for (int k = 0; k < 2; k++) begin
          if (m_snp_targets[k]) begin
            snp_reg[k][snp_line]      <= 1'b1;
            snp_op_reg[k][snp_line]   <= m_snp_opcode;
            snp_htid_reg[k][snp_line] <= m_snp_htid;
            snp_fwd_reg[k][snp_line]  <= m_snp_opcode == `CVH_SNP_SHARED_FWD
                                         || m_snp_opcode == `CVH_SNP_UNIQUE_FWD;
          end
        end
      end

      // Responses and CompAcks sent. A forwarding core sends CompData
      // straight to the requester, which then owes a CompAck to the snoop's
      // htid.
      for (int j = 0; j < 2; j++) begin
        c = slot_c[j];
        l = slot_l[j];
        if (slot_take[j] && ans_ack[j]) begin
          ack_reg[c][l] <= 1'b0;
        end else if (slot_take[j]) begin
          snp_reg[c][l] <= 1'b0;
          f = !c;
          if (slot_op[j] == `CVH_RSP_SNP_FWDED) begin
            rq_reg[f][l]       <= 1'b0;
            ack_reg[f][l]      <= 1'b1;
            ack_htid_reg[f][l] <= snp_htid_reg[c][l];
            if (snp_op_reg[c][l] == `CVH_SNP_SHARED_FWD) begin
              st_reg[f][l] <= ST_S;
              if (st_reg[c][l] == ST_M) st_reg[c][l] <= ST_O;
              if (st_reg[c][l] == ST_E) st_reg[c][l] <= ST_S;
            end else begin
              st_reg[f][l]      <= dirty(st_reg[c][l], wb_copy_reg[c][l]) ? ST_M : ST_E;
              st_reg[c][l]      <= ST_I;
              wb_copy_reg[c][l] <= 1'b0;
            end
          end else if (snp_invalidates(snp_op_reg[c][l])) begin
            st_reg[c][l]      <= ST_I;
            wb_copy_reg[c][l] <= 1'b0;
          end
        end
      end

      // Data messages
      if (s_dat_valid && s_dat_ready) begin
        if (!sd_busy_reg) begin
          sd_busy_reg  <= 1'b1;
          sd_core_reg  <= dat_core;
          sd_line_reg  <= dat_line;
          sd_wdata_reg <= dat_wdata;
          sd_dirty_reg <= s_dat_dirty;
          sd_htid_reg  <= s_dat_htid;
          if (dat_wdata) begin
            wd_reg[dat_core][dat_line] <= 1'b0;
          end else begin
            snp_reg[dat_core][dat_line] <= 1'b0;
            if (snp_op_reg[dat_core][dat_line] != `CVH_SNP_COPY) begin
              st_reg[dat_core][dat_line]      <= ST_I;
              wb_copy_reg[dat_core][dat_line] <= 1'b0;
            end
          end
        end else begin
          sd_busy_reg <= 1'b0;
          if (sd_wdata_reg) wb_copy_reg[sd_core_reg][sd_line_reg] <= 1'b0;
        end
      end
    end
  end

  // Credits
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int k = 0; k < 3; k++) crd_req_reg[k] <= 4'd0;
      crd_rsp_reg <= 4'd0;
      crd_dat_reg <= 4'd0;
      pcrd_reg    <= '0;
    end else begin
      for (int c = 0; c < 2; c++) begin
        for (int k = 0; k < 2; k++) begin
          pcrd_reg[c][k] <= pcrd_reg[c][k]
                            + 4'(m_rsp_valid && m_rsp_ready && m_rsp_opcode == `CVH_MRSP_PCRD_GRANT
                                 && m_rsp_tgt[0] == c[0] && m_rsp_class == 2'(k))
                            - 4'(s_req_valid && s_req_ready && s_req_resv && req_core == c[0]
                                 && req_class == 2'(k));
        end
      end
      for (int k = 0; k < 3; k++) begin
        crd_req_reg[k] <= crd_req_reg[k] + 4'(s_req_crd[k])
                          - 4'(s_req_valid && s_req_ready && req_class == 2'(k));
      end
      crd_rsp_reg <= crd_rsp_reg + 4'(s_rsp_crd) - 4'(s_rsp_valid && s_rsp_ready);
      crd_dat_reg <= crd_dat_reg + 4'(s_dat_crd) - 4'(s_dat_valid && s_dat_ready && !s_dat_beat);
    end
  end

  // ==========================================================================
  // Memory
  // ==========================================================================

  // Reads in order per ID and beats held until taken; writes answered in the
  // order of their AW
  logic [LB_IDS-1:0][1:0] rd_count_reg;
  logic [LB_IDS-1:0]      rd_beat_reg;
  logic                   r_hold_reg;
  logic [2:0]             r_id_reg;
  logic [1:0]             r_resp_reg;

  wire  [2:0]             r_id = r_hold_reg ? r_id_reg : r_pick;
  assign m_axi_rvalid = r_hold_reg || (r_go && rd_count_reg[r_pick] != 2'd0);
  assign m_axi_rid    = {`CVH_AXI_ID_RD, 3'd0, r_id};
  assign m_axi_rresp  = r_hold_reg ? r_resp_reg : (r_resp == `CVH_AXI_RESP_EXOKAY ? 2'b00 : r_resp);
  assign m_axi_rlast  = rd_beat_reg[r_id];
  assign m_axi_arready = ar_accept;

  logic [AW_SLOTS-1:0][2:0] aw_id_reg;
  logic [2:0]             aw_count_reg;
  logic [2:0]             w_done_reg;
  logic                   b_hold_reg;
  logic                   b_resp_reg;

  assign m_axi_awready = aw_accept && aw_count_reg != 3'(AW_SLOTS);
  assign m_axi_wready  = w_accept;
  assign m_axi_bvalid  = b_hold_reg || (b_go && aw_count_reg != 3'd0 && w_done_reg != 3'd0);
  assign m_axi_bid     = {`CVH_AXI_ID_WR, 3'd0, aw_id_reg[0]};
  assign m_axi_bresp   = (b_hold_reg ? b_resp_reg : b_error) ? `CVH_AXI_RESP_SLVERR
                                                             : `CVH_AXI_RESP_OKAY;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_count_reg <= '0;
      rd_beat_reg  <= '0;
      r_hold_reg   <= 1'b0;
      r_id_reg     <= 3'd0;
      r_resp_reg   <= 2'd0;
      aw_id_reg    <= '0;
      aw_count_reg <= 3'd0;
      w_done_reg   <= 3'd0;
      b_hold_reg   <= 1'b0;
      b_resp_reg   <= 1'b0;
    end else begin
      r_hold_reg <= m_axi_rvalid && !m_axi_rready;
      r_id_reg   <= r_id;
      r_resp_reg <= m_axi_rresp;
      for (int i = 0; i < LB_IDS; i++) begin
        rd_count_reg[i] <= rd_count_reg[i]
                           + 2'(m_axi_arvalid && m_axi_arready && m_axi_arid[2:0] == 3'(i))
                           - 2'(m_axi_rvalid && m_axi_rready && m_axi_rlast && r_id == 3'(i));
        if (m_axi_rvalid && m_axi_rready && r_id == 3'(i)) rd_beat_reg[i] <= !rd_beat_reg[i];
      end

      b_hold_reg <= m_axi_bvalid && !m_axi_bready;
      b_resp_reg <= m_axi_bresp == `CVH_AXI_RESP_SLVERR;
      if (m_axi_bvalid && m_axi_bready) begin
        for (int k = 0; k < AW_SLOTS - 1; k++) aw_id_reg[k] <= aw_id_reg[k+1];
      end
      if (m_axi_awvalid && m_axi_awready) begin
        aw_id_reg[aw_count_reg - 3'(m_axi_bvalid && m_axi_bready)] <= m_axi_awid[2:0];
      end
      aw_count_reg <= aw_count_reg + 3'(m_axi_awvalid && m_axi_awready)
                      - 3'(m_axi_bvalid && m_axi_bready);
      w_done_reg <= w_done_reg + 3'(m_axi_wvalid && m_axi_wready && m_axi_wlast)
                    - 3'(m_axi_bvalid && m_axi_bready);
    end
  end

  // ==========================================================================
  // Environment checks
  // ==========================================================================

  // Every message names one of the two cores and a line in flight; a
  // message the model does not expect fails here
  wire rsp_expected = m_rsp_tgt[`CVH_CORE_W-1:1] == '0 && int'(m_rsp_txn) < LINES
                      && (m_rsp_opcode == `CVH_MRSP_PCRD_GRANT || rq_reg[rsp_core][rsp_line]);
  wire dat_expected = m_dat_tgt[`CVH_CORE_W-1:1] == '0 && int'(m_dat_txn) < LINES
                      && m_dat_opcode == `CVH_MDAT_COMP_DATA && rq_reg[mdat_core][mdat_line]
                      && rq_op_reg[mdat_core][mdat_line] != OP_WB
                      && rq_op_reg[mdat_core][mdat_line] != OP_EV;
  wire snp_expected = snp_line_ok && m_snp_targets[`CVH_CORES-1:2] == '0
                      && m_snp_opcode != `CVH_SNP_INV_SET
                      && (!(m_snp_opcode == `CVH_SNP_SHARED_FWD || m_snp_opcode == `CVH_SNP_UNIQUE_FWD)
                          || (m_snp_fwd_core[`CVH_CORE_W-1:1] == '0 && m_snp_fwd_txn == `CVH_TXN_W'(snp_line)
                              && !m_snp_targets[m_snp_fwd_core[0]] && rq_reg[m_snp_fwd_core[0]][snp_line]));

  always @(posedge clk) begin
    if (rst_n) begin
      e_rsp_expected : assert (!m_rsp_valid || rsp_expected);
      e_dat_expected : assert (!m_dat_valid || dat_expected);
      e_snp_expected : assert (!m_snp_valid || snp_expected);
      e_read_bound : assert (!(m_axi_arvalid && m_axi_arready) || rd_count_reg[m_axi_arid[2:0]] != 2'd3);
    end
  end

  // ==========================================================================
  // Port properties
  // ==========================================================================

  // Exclusive grant while the other core holds the line or owes the answer
  // to an invalidating snoop
  logic              ex_valid;
  logic              ex_core;
  logic [LINE_W-1:0] ex_line;
  always_comb begin
    ex_valid = 1'b0;
    ex_core  = rsp_core;
    ex_line  = rsp_line;
    if (rsp_take && (m_rsp_opcode == `CVH_MRSP_GRANT || m_rsp_opcode == `CVH_MRSP_COMP_UPG)) begin
      ex_valid = 1'b1;
    end else if (mdat_take && !m_dat_beat && m_dat_opcode == `CVH_MDAT_COMP_DATA
                 && (m_dat_state == `CVH_GSTATE_E || m_dat_state == `CVH_GSTATE_M)) begin
      ex_valid = 1'b1;
      ex_core  = mdat_core;
      ex_line  = mdat_line;
    end
  end

  wire ex_other_copy = holds(st_reg[!ex_core][ex_line], wb_copy_reg[!ex_core][ex_line])
                       || (snp_reg[!ex_core][ex_line] && snp_invalidates(snp_op_reg[!ex_core][ex_line]));

  // Line under a Grant, from its acceptance to the CompAck of its data
  logic [LINES-1:0] gr_out_reg;
  logic [LINES-1:0] gr_core_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      gr_out_reg  <= '0;
      gr_core_reg <= '0;
    end else begin
      for (int j = 0; j < 2; j++) begin
        if (slot_take[j] && ans_ack[j] && gr_out_reg[slot_l[j]] && gr_core_reg[slot_l[j]] == slot_c[j]) begin
          gr_out_reg[slot_l[j]] <= 1'b0;
        end
      end
      if (rsp_take && m_rsp_opcode == `CVH_MRSP_GRANT) begin
        gr_out_reg[rsp_line]  <= 1'b1;
        gr_core_reg[rsp_line] <= rsp_core;
      end
    end
  end

  wire gr_snooped = m_snp_valid && gr_out_reg[snp_line];
  wire gr_rsp_other = m_rsp_valid && gr_out_reg[rsp_line] && m_rsp_opcode != `CVH_MRSP_RETRY_ACK
                      && m_rsp_opcode != `CVH_MRSP_PCRD_GRANT && gr_core_reg[rsp_line] != rsp_core;
  wire gr_dat_other = m_dat_valid && gr_out_reg[mdat_line] && gr_core_reg[mdat_line] != mdat_core;

  always @(posedge clk) begin
    if (rst_n) begin
      a_excl_port : assert (!ex_valid || !ex_other_copy);
      a_grant_port_unsnooped : assert (!gr_snooped);
      a_grant_port_no_rsp : assert (!gr_rsp_other);
      a_grant_port_no_data : assert (!gr_dat_other);
    end
  end

  // ==========================================================================
  // Reachability
  // ==========================================================================

  // A ReadUnique miss granted, its data from a line buffer, its CompAck,
  // then the other core's request served on the same line
  logic [LINES-1:0] seq_grant_reg;
  logic [LINES-1:0] seq_data_reg;
  logic [LINES-1:0] seq_acked_reg;
  logic [LINES-1:0] seq_core_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seq_grant_reg <= '0;
      seq_data_reg  <= '0;
      seq_acked_reg <= '0;
      seq_core_reg  <= '0;
    end else begin
      if (rsp_take && m_rsp_opcode == `CVH_MRSP_GRANT && rq_op_reg[rsp_core][rsp_line] == OP_RU
          && !seq_grant_reg[rsp_line]) begin
        seq_grant_reg[rsp_line] <= 1'b1;
        seq_core_reg[rsp_line]  <= rsp_core;
      end
      if (mdat_take && m_dat_beat && seq_grant_reg[mdat_line] && seq_core_reg[mdat_line] == mdat_core
          && m_dat_htid[`CVH_HTID_KIND] == `CVH_HTID_LB) begin
        seq_data_reg[mdat_line] <= 1'b1;
      end
      for (int j = 0; j < 2; j++) begin
        if (slot_take[j] && ans_ack[j] && seq_data_reg[slot_l[j]] && seq_core_reg[slot_l[j]] == slot_c[j]) begin
          seq_acked_reg[slot_l[j]] <= 1'b1;
        end
      end
    end
  end

  wire other_served = (m_snp_valid && seq_acked_reg[snp_line])
                      || (m_rsp_valid && seq_acked_reg[rsp_line] && seq_core_reg[rsp_line] != rsp_core)
                      || (m_dat_valid && seq_acked_reg[mdat_line] && seq_core_reg[mdat_line] != mdat_core);

  always @(posedge clk) begin
    if (rst_n) begin
      c_grant : cover (rsp_take && m_rsp_opcode == `CVH_MRSP_GRANT);
      c_grant_data_ack : cover (seq_acked_reg != '0);
      c_other_after_ack : cover (other_served);
    end
  end

endmodule
