// ============================================================================
// cvh_tracker.v
// Transaction trackers with hazard chain and release
// ============================================================================
`include "cvh_defs.vh"
`include "cvh_regs.vh"

module cvh_tracker #(
    parameter TRACKERS          = 64,
    parameter VICTIMS           = 64,
    parameter SF_SETS           = 8192,
    parameter TIMEOUT_TICK_LOG2 = 8,
    parameter ACKS              = 16,
    parameter LINE_BUFS         = 64
) (
    input wire clk,
    input wire rst_n,

    // Allocation and release
    input  wire                        alloc_valid,
    input  wire [$clog2(TRACKERS)-1:0] alloc_trk,
    input  wire [    `CVH_CLASS_W-1:0] alloc_class,
    input  wire [   `CVH_REQ_OP_W-1:0] alloc_opcode,
    input  wire [       `CVH_LA_W-1:0] alloc_la,
    input  wire [     `CVH_CORE_W-1:0] alloc_src,
    input  wire [      `CVH_TXN_W-1:0] alloc_txn,
    output wire [        TRACKERS-1:0] trk_free,
    output wire                        rel_valid,
    output wire [$clog2(TRACKERS)-1:0] rel_trk,
    output wire [    `CVH_CLASS_W-1:0] rel_class,

    // Recalling victim entries
    input wire                       rc_alloc_hit,
    input wire [((VICTIMS > 1) ? $clog2(VICTIMS) : 1)-1:0] rc_alloc_vic,
    input wire [        VICTIMS-1:0] vic_recalling,
    input wire                       rc_entry_ok,

    // Lookup candidates
    output wire                        new_valid,
    input  wire                        new_ready,
    output wire [$clog2(TRACKERS)-1:0] new_trk,
    output wire [   `CVH_REQ_OP_W-1:0] new_opcode,
    output wire [       `CVH_LA_W-1:0] new_la,
    output wire [     `CVH_CORE_W-1:0] new_src,
    output wire                        rep_valid,
    input  wire                        rep_ready,
    output wire [$clog2(TRACKERS)-1:0] rep_trk,
    output wire [   `CVH_REQ_OP_W-1:0] rep_opcode,
    output wire [       `CVH_LA_W-1:0] rep_la,
    output wire [     `CVH_CORE_W-1:0] rep_src,

    // Busy-way query
    input  wire [$clog2(SF_SETS)-1:0] bw_set,
    output wire [               11:0] bw_ways,

    // Lookup result
    input wire                        res_valid,
    input wire [$clog2(TRACKERS)-1:0] res_trk,
    input wire                        res_wait_way,
    input wire                        res_wait_free,
    input wire                        res_wait_recall,
    input wire [((VICTIMS > 1) ? $clog2(VICTIMS) : 1)-1:0] res_wait_vic,
    input wire                        res_hold_way,
    input wire [ $clog2(SF_SETS)-1:0] res_set,
    input wire [                 3:0] res_way,
    input wire                        res_snp_valid,
    input wire [   `CVH_SNP_OP_W-1:0] res_snp_op,
    input wire [      `CVH_CORES-1:0] res_snp_targets,
    input wire                        res_fwd_valid,
    input wire [     `CVH_CORE_W-1:0] res_fwd_core,
    input wire [                 1:0] res_grant,
    input wire                        res_rd_now,
    input wire                        res_rd_nofwd,
    input wire [                 1:0] res_reply,
    input wire [   `CVH_GSTATE_W-1:0] res_gstate,
    input wire                        res_dirty,
    input wire                        res_need_ack,

    // Per-tracker flags and fields
    output wire [     TRACKERS*`CVH_LA_W-1:0] trk_la,
    output wire [   TRACKERS*`CVH_CORE_W-1:0] trk_src,
    output wire [    TRACKERS*`CVH_TXN_W-1:0] trk_txn,
    output wire [               TRACKERS-1:0] trk_dirty,
    output wire [               TRACKERS-1:0] trk_snp_req,
    output wire [ TRACKERS*`CVH_SNP_OP_W-1:0] trk_snp_op,
    output wire [    TRACKERS*`CVH_CORES-1:0] trk_snp_targets,
    output wire [               TRACKERS-1:0] trk_rd_req,
    output wire [               TRACKERS-1:0] trk_msg_req,
    output wire [TRACKERS*`CVH_MRSP_OP_W-1:0] trk_msg_op,
    output wire [               TRACKERS-1:0] trk_acking,

    // Service pulses
    input wire                                       snp_sent_valid,
    input wire [               $clog2(TRACKERS)-1:0] snp_sent_trk,
    input wire [                 `CVH_RSP_SLOTS-1:0] rsp_valid,
    input wire [                 `CVH_RSP_SLOTS-1:0] rsp_fwded,
    input wire [                 `CVH_RSP_SLOTS-1:0] ack_valid,
    input wire [`CVH_RSP_SLOTS*$clog2(TRACKERS)-1:0] rsp_trk,
    input wire [     `CVH_RSP_SLOTS*`CVH_CORE_W-1:0] rsp_src,
    input wire                                       drsp_valid,
    input wire [               $clog2(TRACKERS)-1:0] drsp_trk,
    input wire [                    `CVH_CORE_W-1:0] drsp_src,
    input wire                                       dfirst_valid,
    input wire [               $clog2(TRACKERS)-1:0] dfirst_trk,
    input wire [                    `CVH_CORE_W-1:0] dfirst_src,
    output wire                                      dfirst_taken,
    input wire                                       rd_issue_valid,
    input wire [               $clog2(TRACKERS)-1:0] rd_issue_trk,
    input wire                                       rd_done_valid,
    input wire [               $clog2(TRACKERS)-1:0] rd_done_trk,
    input wire                                       msg_sent_valid,
    input wire [               $clog2(TRACKERS)-1:0] msg_sent_trk,
    input wire                                       fg_sent_valid,
    input wire [               $clog2(TRACKERS)-1:0] fg_sent_trk,
    input wire                                       wdata_done_valid,
    input wire [               $clog2(TRACKERS)-1:0] wdata_done_trk,

    // Operations executed at the home
    input  wire [TRACKERS-1:0] trk_home,
    input  wire [TRACKERS-1:0] trk_home_hold,
    output wire [TRACKERS-1:0] trk_rsp_done,

    // Timeouts
    input  wire                             timeout_en,
    input  wire [`CVH_TIMEOUT_LIMIT_W-1:0]  timeout_limit,
    output wire                             timeout_valid,
    output wire [         `CVH_HTID_W-1:0]  timeout_htid,
    output wire [                     5:0]  timeout_wait,

    // Errors
    output wire                   proto_err_valid,
    output wire [            1:0] proto_err_count,
    output wire [            3:0] proto_err_code,
    output wire [`CVH_HTID_W-1:0] proto_err_htid,
    output wire                   proto_err_data,

    // Set recovery
    input  wire                res_wait_park,
    input  wire                rcv_wake,
    output wire [TRACKERS-1:0] trk_looked,
    output wire [    ACKS-1:0] acking_valid,
    output wire [ACKS*`CVH_LA_W-1:0] acking_la,

    // Hand-off to the line buffer of the read
    input  wire [TRACKERS*((LINE_BUFS > 1) ? $clog2(LINE_BUFS) : 1)-1:0] trk_buf,
    output wire                                  det_valid,
    output wire [          $clog2(TRACKERS)-1:0] det_trk,
    output wire [               `CVH_CORE_W-1:0] det_src,
    output wire [                `CVH_TXN_W-1:0] det_txn,
    output wire [             `CVH_GSTATE_W-1:0] det_gstate,
    output wire                                  det_need_ack,
    output wire                                  det_hold,
    output wire [           $clog2(SF_SETS)-1:0] det_set,
    output wire [                           3:0] det_way,
    input  wire [                 LINE_BUFS-1:0] lb_held,
    input  wire [               LINE_BUFS*6-1:0] lb_wait_flags,
    input  wire                                  lb_line_hit,
    input  wire [((LINE_BUFS > 1) ? $clog2(LINE_BUFS) : 1)-1:0] lb_line_idx,
    input  wire [                          11:0] lb_bw_ways,
    input  wire                                  lb_set_held,
    input  wire                                  lb_free_hold,
    input  wire [           $clog2(SF_SETS)-1:0] lb_free_set,

    // Full-set retry
    input  wire                        alloc_resv,
    input  wire [$clog2(TRACKERS)-1:0] bw_trk,
    output wire                        bw_full,
    input  wire                        rty_room,
    output wire                        rel_retry,
    output wire [     `CVH_CORE_W-1:0] rel_src,
    output wire [      `CVH_TXN_W-1:0] rel_txn
);

  localparam TRK_W = $clog2(TRACKERS);
  localparam LA_W = `CVH_LA_W;
  localparam CORE_W = `CVH_CORE_W;
  localparam TXN_W = `CVH_TXN_W;
  localparam OP_W = `CVH_REQ_OP_W;
  localparam CLASS_W = `CVH_CLASS_W;
  localparam SET_W = $clog2(SF_SETS);
  localparam WAY_W = 4;
  localparam PICK_W = (TRACKERS > 1) ? $clog2(TRACKERS) : 1;
  localparam ACK_W = (ACKS > 1) ? $clog2(ACKS) : 1;
  localparam LB_W = (LINE_BUFS > 1) ? $clog2(LINE_BUFS) : 1;
  localparam SLOTS = `CVH_RSP_SLOTS;

  // ==========================================================================
  // Entry registers
  // ==========================================================================

  reg  [TRACKERS*CLASS_W-1:0] class_reg;
  reg  [   TRACKERS*OP_W-1:0] opcode_reg;
  reg  [   TRACKERS*LA_W-1:0] la_reg;
  reg  [ TRACKERS*CORE_W-1:0] src_reg;
  reg  [  TRACKERS*TXN_W-1:0] txn_reg;

  reg                         rel_valid_reg;
  reg  [           TRK_W-1:0] rel_trk_reg;
  reg  [         CLASS_W-1:0] rel_class_reg;
  reg                         rel_hold_reg;
  reg  [           SET_W-1:0] rel_set_reg;
  reg                         rel_ack_reg;
  reg  [           ACK_W-1:0] rel_ack_idx_reg;
  reg                         rel_lb_reg;
  reg  [            LB_W-1:0] rel_lb_idx_reg;

  wire [        TRACKERS-1:0] entry_valid;
  wire [        TRACKERS-1:0] entry_pend;
  wire [        TRACKERS-1:0] entry_hold;
  wire [  TRACKERS*SET_W-1:0] entry_set;
  wire [  TRACKERS*WAY_W-1:0] entry_way;
  wire [        TRACKERS-1:0] entry_retry;
  wire                        alloc_lookup;

  // The entry being released stays valid for its release cycle and is left
  // out of the hazard compare, so a request to its line allocated in that
  // cycle does not chain behind it and miss the wake-up.
  wire [        TRACKERS-1:0] rel_mask;
  wire [        TRACKERS-1:0] live;

  assign rel_mask = rel_valid_reg ? ({{(TRACKERS - 1) {1'b0}}, 1'b1} << rel_trk_reg)
                                  : {TRACKERS{1'b0}};

  assign trk_free = ~entry_valid;
  assign trk_la = la_reg;
  assign trk_src = src_reg;
  assign trk_txn = txn_reg;

  // Request fields
  integer e;

  always @(posedge clk) begin
    for (e = 0; e < TRACKERS; e = e + 1) begin
      if (alloc_valid && (alloc_trk == e[TRK_W-1:0])) begin
        class_reg[e*CLASS_W+:CLASS_W] <= alloc_class;
        opcode_reg[e*OP_W+:OP_W]      <= alloc_opcode;
        la_reg[e*LA_W+:LA_W]          <= alloc_la;
        src_reg[e*CORE_W+:CORE_W]     <= alloc_src;
        txn_reg[e*TXN_W+:TXN_W]       <= alloc_txn;
      end
    end
  end

  // ==========================================================================
  // New candidate
  // ==========================================================================

  reg              new_valid_reg;
  reg [ TRK_W-1:0] new_trk_reg;
  reg [  OP_W-1:0] new_opcode_reg;
  reg [  LA_W-1:0] new_la_reg;
  reg [CORE_W-1:0] new_src_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      new_valid_reg <= 1'b0;
    end else begin
      new_valid_reg <= alloc_valid && alloc_lookup;
    end
  end

  always @(posedge clk) begin
    if (alloc_valid) begin
      new_trk_reg    <= alloc_trk;
      new_opcode_reg <= alloc_opcode;
      new_la_reg     <= alloc_la;
      new_src_reg    <= alloc_src;
    end
  end

  assign new_valid  = new_valid_reg;
  assign new_trk    = new_trk_reg;
  assign new_opcode = new_opcode_reg;
  assign new_la     = new_la_reg;
  assign new_src    = new_src_reg;

  // ==========================================================================
  // Pending lookups
  // ==========================================================================

  reg               rep_valid_reg;
  reg  [ TRK_W-1:0] rep_trk_reg;
  reg  [  OP_W-1:0] rep_opcode_reg;
  reg  [  LA_W-1:0] rep_la_reg;
  reg  [CORE_W-1:0] rep_src_reg;

  wire              pend_any;
  wire [PICK_W-1:0] pend_idx;
  wire              rep_load = pend_any && (!rep_valid_reg || rep_ready);

  /* verilator lint_off PINCONNECTEMPTY */
  cvh_rr_arb #(
      .N(TRACKERS)
  ) u_rep_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (entry_pend),
      .advance    (rep_load),
      .grant_valid(pend_any),
      .grant      (),
      .grant_idx  (pend_idx)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  always @(posedge clk) begin
    if (!rst_n) begin
      rep_valid_reg <= 1'b0;
    end else if (rep_load) begin
      rep_valid_reg <= 1'b1;
    end else if (rep_ready) begin
      rep_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (rep_load) begin
      rep_trk_reg    <= pend_idx;
      rep_opcode_reg <= opcode_reg[pend_idx*OP_W+:OP_W];
      rep_la_reg     <= la_reg[pend_idx*LA_W+:LA_W];
      rep_src_reg    <= src_reg[pend_idx*CORE_W+:CORE_W];
    end
  end

  assign rep_valid  = rep_valid_reg;
  assign rep_trk    = rep_trk_reg;
  assign rep_opcode = rep_opcode_reg;
  assign rep_la     = rep_la_reg;
  assign rep_src    = rep_src_reg;

  // ==========================================================================
  // Entry state
  // ==========================================================================

  // Line holds of the CompAck table
  wire                   ack_line_hit;
  wire [      ACK_W-1:0] ack_line_idx;
  wire [       ACKS-1:0] ack_entry_valid;
  wire                   ack_set_held;
  wire [      SLOTS-1:0] ack_free_hold;
  wire [SLOTS*SET_W-1:0] ack_free_set;
  wire [           11:0] ack_bw_ways;

  cvh_tracker_entry #(
      .TRACKERS (TRACKERS),
      .VICTIMS  (VICTIMS),
      .SF_SETS  (SF_SETS),
      .ACKS     (ACKS),
      .LINE_BUFS(LINE_BUFS)
  ) u_entry (
      .clk            (clk),
      .rst_n          (rst_n),
      .alloc_valid    (alloc_valid),
      .alloc_trk      (alloc_trk),
      .alloc_la       (alloc_la),
      .alloc_resv     (alloc_resv),
      .la             (la_reg),
      .rc_alloc_hit   (rc_alloc_hit),
      .rc_alloc_vic   (rc_alloc_vic),
      .ack_line_hit   (ack_line_hit),
      .ack_line_idx   (ack_line_idx),
      .lb_line_hit    (lb_line_hit),
      .lb_line_idx    (lb_line_idx),
      .alloc_lookup   (alloc_lookup),
      .rel_valid      (rel_valid_reg),
      .rel_trk        (rel_trk_reg),
      .rel_mask       (rel_mask),
      .rel_hold       (rel_hold_reg),
      .rel_set        (rel_set_reg),
      .rel_ack        (rel_ack_reg),
      .rel_ack_idx    (rel_ack_idx_reg),
      .rel_lb         (rel_lb_reg),
      .rel_lb_idx     (rel_lb_idx_reg),
      .new_valid      (new_valid_reg),
      .new_ready      (new_ready),
      .new_trk        (new_trk_reg),
      .rep_load       (rep_load),
      .rep_idx        (pend_idx),
      .res_valid      (res_valid),
      .res_trk        (res_trk),
      .res_wait_way   (res_wait_way),
      .res_wait_free  (res_wait_free),
      .res_wait_recall(res_wait_recall),
      .res_wait_vic   (res_wait_vic),
      .res_wait_park  (res_wait_park),
      .res_hold_way   (res_hold_way),
      .res_set        (res_set),
      .res_way        (res_way),
      .rcv_wake       (rcv_wake),
      .rc_entry_ok    (rc_entry_ok),
      .vic_recalling  (vic_recalling),
      .ack_entry_valid(ack_entry_valid),
      .ack_set_held   (ack_set_held),
      .ack_free_hold  (ack_free_hold),
      .ack_free_set   (ack_free_set),
      .lb_held        (lb_held),
      .lb_set_held    (lb_set_held),
      .lb_free_hold   (lb_free_hold),
      .lb_free_set    (lb_free_set),
      .bw_set         (bw_set),
      .bw_trk         (bw_trk),
      .ack_bw_ways    (ack_bw_ways),
      .lb_bw_ways     (lb_bw_ways),
      .bw_ways        (bw_ways),
      .bw_full        (bw_full),
      .valid          (entry_valid),
      .live           (live),
      .pend           (entry_pend),
      .hold           (entry_hold),
      .set            (entry_set),
      .way            (entry_way),
      .retry          (entry_retry),
      .looked         (trk_looked)
  );

  // ==========================================================================
  // Service flags
  // ==========================================================================

  wire [TRACKERS-1:0] done;
  wire [TRACKERS-1:0] ack_only;
  wire [TRACKERS-1:0] handoff;
  wire [TRACKERS*`CVH_GSTATE_W-1:0] flow_gstate;
  wire [TRACKERS-1:0] need_ack;
  wire [TRACKERS-1:0] flow_snp_req;
  wire [TRACKERS-1:0] flow_msg_req;
  wire [   SLOTS-1:0] ack_taken;
  wire [   SLOTS-1:0] ack_from_req;
  wire [   SLOTS-1:0] ack_to_flow = ack_valid & ~ack_taken & ack_from_req;
  wire [   SLOTS-1:0] rsp_refused;
  wire [   SLOTS-1:0] ack_refused;
  wire                drsp_refused;
  wire [TRACKERS*6-1:0] flow_wait_flags;
  wire                res_wait = res_wait_way || res_wait_free || res_wait_recall || res_wait_park;

  // The home-operation hold is registered so that no path runs from
  // cvh_homeop through the release arbiter to the hand-off outputs. It rises
  // in the cycle after allocation, well before the lookup result, so no entry
  // settles under a hold not yet seen.
  reg  [TRACKERS-1:0] home_hold_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      home_hold_reg <= {TRACKERS{1'b0}};
    end else begin
      home_hold_reg <= trk_home_hold;
    end
  end

  cvh_tracker_flow #(
      .TRACKERS(TRACKERS)
  ) u_flow (
      .clk             (clk),
      .rst_n           (rst_n),
      .alloc_valid     (alloc_valid),
      .alloc_trk       (alloc_trk),
      .rel_valid       (rel_valid_reg),
      .rel_trk         (rel_trk_reg),
      .res_valid       (res_valid),
      .res_trk         (res_trk),
      .res_wait        (res_wait),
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
      .snp_sent_valid  (snp_sent_valid),
      .snp_sent_trk    (snp_sent_trk),
      .rsp_valid       (rsp_valid),
      .rsp_fwded       (rsp_fwded),
      .ack_valid       (ack_to_flow),
      .rsp_trk         (rsp_trk),
      .rsp_src         (rsp_src),
      .drsp_valid      (drsp_valid),
      .drsp_trk        (drsp_trk),
      .drsp_src        (drsp_src),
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
      .home            (trk_home),
      .home_hold       (home_hold_reg),
      .rsp_done        (trk_rsp_done),
      .trk_gstate      (flow_gstate),
      .trk_dirty       (trk_dirty),
      .trk_snp_req     (flow_snp_req),
      .trk_snp_op      (trk_snp_op),
      .trk_snp_targets (trk_snp_targets),
      .trk_rd_req      (trk_rd_req),
      .trk_msg_req     (flow_msg_req),
      .trk_msg_op      (trk_msg_op),
      .done            (done),
      .ack_only        (ack_only),
      .handoff         (handoff),
      .need_ack        (need_ack),
      .wait_flags      (flow_wait_flags),
      .rsp_refused     (rsp_refused),
      .ack_refused     (ack_refused),
      .drsp_refused    (drsp_refused)
  );

  // Nothing that names a tracker goes out while its previous transaction
  // waits for CompAck in the table
  assign trk_snp_req  = flow_snp_req & ~trk_acking;
  assign trk_msg_req  = flow_msg_req & ~trk_acking;

  // ==========================================================================
  // Refused answers and CompAcks
  // ==========================================================================

  // A CompAck is taken only from the requester. The compare is made per slot
  // on the selected requester, beside the CompAck table's own compare.
  genvar s;
  generate
    for (s = 0; s < SLOTS; s = s + 1) begin : g_ack_src
      assign ack_from_req[s] = (src_reg[rsp_trk[s*TRK_W+:TRK_W]*CORE_W+:CORE_W]
                                == rsp_src[s*CORE_W+:CORE_W]);
    end
  endgenerate

  wire [SLOTS-1:0] slot_refused = rsp_refused | ack_refused
                                  | (ack_valid & ~ack_taken & ~ack_from_req);

  // An answer or CompAck to a tracker that is neither live nor in the
  // CompAck table names a free tracker (code 4), any other is unexpected (5).
  // The record takes its tracker and code from the first refused slot, else
  // from the data answer, and an s_dat answer alone is recorded for the data
  // intake. Its count holds every refused message of the cycle.
  reg             rsp_to_free;
  reg [TRK_W-1:0] refused_trk;

  always @* begin : p_rsp_free
    integer j;
    reg [TRK_W-1:0] named;
    rsp_to_free = !live[drsp_trk] && !trk_acking[drsp_trk];
    refused_trk = drsp_trk;
    for (j = SLOTS - 1; j >= 0; j = j - 1) begin
      named = rsp_trk[j*TRK_W+:TRK_W];
      if (slot_refused[j]) begin
        rsp_to_free = !live[named] && !trk_acking[named];
        refused_trk = named;
      end
    end
  end

  reg [      1:0] proto_count_reg;
  reg [      3:0] proto_code_reg;
  reg [TRK_W-1:0] proto_trk_reg;
  reg             proto_data_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      proto_count_reg <= 2'd0;
    end else begin
      proto_count_reg <= {1'b0, slot_refused[0]} + {1'b0, slot_refused[1]} + {1'b0, drsp_refused};
    end
  end

  always @(posedge clk) begin
    proto_code_reg <= rsp_to_free ? 4'd4 : 4'd5;
    proto_trk_reg  <= refused_trk;
    proto_data_reg <= !(|slot_refused);
  end

  wire [`CVH_TRK_W-1:0] proto_trk_field = {{(`CVH_TRK_W - TRK_W) {1'b0}}, proto_trk_reg};

  assign proto_err_valid = (proto_count_reg != 2'd0);
  assign proto_err_count = proto_count_reg;
  assign proto_err_code  = proto_code_reg;
  assign proto_err_htid  = {`CVH_HTID_TRK, proto_trk_field};
  assign proto_err_data  = proto_data_reg;

  // ==========================================================================
  // Release
  // ==========================================================================

  wire              rel_any;
  wire [PICK_W-1:0] rel_idx;
  reg               rel_retry_reg;
  wire              ack_room;
  wire [ ACK_W-1:0] ack_wr_idx;

  // An entry left waiting only for its CompAck releases into the CompAck
  // table while the table has room, unless the CompAck arrives in that cycle.
  reg               rel_ack_now;

  always @* begin : p_rel_ack
    integer j;
    rel_ack_now = ack_only[rel_idx];
    for (j = 0; j < SLOTS; j = j + 1) begin
      if (ack_to_flow[j] && (rsp_trk[j*TRK_W+:TRK_W] == rel_idx)) begin
        rel_ack_now = 1'b0;
      end
    end
  end

  wire ack_wr_valid = rel_any && rel_ack_now;

  // Retry queue room, registered for the same reason. It does not yet count
  // the push of a retry released in the last cycle, so retries are released
  // at most every other cycle.
  reg  rty_room_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      rty_room_reg <= 1'b0;
    end else begin
      rty_room_reg <= rty_room;
    end
  end

  wire retry_room = rty_room_reg && !rel_retry_reg;

  /* verilator lint_off PINCONNECTEMPTY */
  cvh_rr_arb #(
      .N(TRACKERS)
  ) u_rel_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (live & (done | handoff | (ack_only & {TRACKERS{ack_room}})
                           | (entry_retry & {TRACKERS{retry_room}}))),
      .advance    (rel_any),
      .grant_valid(rel_any),
      .grant      (),
      .grant_idx  (rel_idx)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // The hand-off is written into the line buffer table in the grant cycle,
  // like the CompAck table, so the line is never left unguarded
  wire            handoff_now = rel_any && handoff[rel_idx];
  wire [LB_W-1:0] rel_buf = trk_buf[rel_idx*LB_W+:LB_W];

  assign det_valid    = handoff_now;
  assign det_trk      = rel_idx;
  assign det_src      = src_reg[rel_idx*CORE_W+:CORE_W];
  assign det_txn      = txn_reg[rel_idx*TXN_W+:TXN_W];
  assign det_gstate   = flow_gstate[rel_idx*`CVH_GSTATE_W+:`CVH_GSTATE_W];
  assign det_need_ack = need_ack[rel_idx];
  assign det_hold     = entry_hold[rel_idx];
  assign det_set      = entry_set[rel_idx*SET_W+:SET_W];
  assign det_way      = entry_way[rel_idx*WAY_W+:WAY_W];

  always @(posedge clk) begin
    if (!rst_n) begin
      rel_valid_reg <= 1'b0;
      rel_ack_reg   <= 1'b0;
      rel_lb_reg    <= 1'b0;
    end else begin
      rel_valid_reg <= rel_any;
      rel_ack_reg   <= ack_wr_valid;
      rel_lb_reg    <= handoff_now;
    end
  end

  always @(posedge clk) begin
    if (rel_any) begin
      rel_trk_reg     <= rel_idx;
      rel_class_reg   <= class_reg[rel_idx*CLASS_W+:CLASS_W];
      rel_hold_reg    <= entry_hold[rel_idx];
      rel_set_reg     <= entry_set[rel_idx*SET_W+:SET_W];
      rel_ack_idx_reg <= ack_wr_idx;
      rel_lb_idx_reg  <= rel_buf;
    end
  end

  // ==========================================================================
  // CompAck table
  // ==========================================================================

  cvh_tracker_ack #(
      .TRACKERS(TRACKERS),
      .ACKS    (ACKS),
      .SF_SETS (SF_SETS)
  ) u_ack (
      .clk         (clk),
      .rst_n       (rst_n),
      .wr_valid    (ack_wr_valid),
      .wr_trk      (rel_idx),
      .wr_src      (src_reg[rel_idx*CORE_W+:CORE_W]),
      .wr_la       (la_reg[rel_idx*LA_W+:LA_W]),
      .wr_hold     (entry_hold[rel_idx]),
      .wr_set      (entry_set[rel_idx*SET_W+:SET_W]),
      .wr_way      (entry_way[rel_idx*WAY_W+:WAY_W]),
      .room        (ack_room),
      .wr_idx      (ack_wr_idx),
      .ack_valid   (ack_valid),
      .ack_trk     (rsp_trk),
      .ack_src     (rsp_src),
      .ack_taken   (ack_taken),
      .trk_acking  (trk_acking),
      .alloc_la    (alloc_la),
      .line_hit    (ack_line_hit),
      .line_idx    (ack_line_idx),
      .bw_set      (bw_set),
      .bw_ways     (ack_bw_ways),
      .res_set     (res_set),
      .res_set_held(ack_set_held),
      .free_hold   (ack_free_hold),
      .free_set    (ack_free_set),
      .entry_valid (ack_entry_valid),
      .entry_la    (acking_la)
  );

  assign acking_valid = ack_entry_valid;

  assign rel_valid = rel_valid_reg;
  assign rel_trk   = rel_trk_reg;
  assign rel_class = rel_class_reg;

  // Retried entry: its requester gets RetryAck from the ingress
  reg [CORE_W-1:0] rel_src_reg;
  reg [ TXN_W-1:0] rel_txn_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      rel_retry_reg <= 1'b0;
    end else begin
      rel_retry_reg <= rel_any && entry_retry[rel_idx];
    end
  end

  always @(posedge clk) begin
    if (rel_any) begin
      rel_src_reg <= src_reg[rel_idx*CORE_W+:CORE_W];
      rel_txn_reg <= txn_reg[rel_idx*TXN_W+:TXN_W];
    end
  end

  assign rel_retry = rel_retry_reg;
  assign rel_src   = rel_src_reg;
  assign rel_txn   = rel_txn_reg;

  // ==========================================================================
  // Timeouts
  // ==========================================================================

  // The timer watches live trackers only. An entry released into the CompAck
  // table has ended its allocation, and the next allocation restarts the age,
  // so a late CompAck is never charged to the following transaction. A live
  // transaction held back by the previous CompAck reports it as its wait.
  reg [TRACKERS*6-1:0] wait_flags;

  always @* begin : p_wait_flags
    integer t;
    wait_flags = flow_wait_flags;
    for (t = 0; t < TRACKERS; t = t + 1) begin
      wait_flags[t*6+5] = flow_wait_flags[t*6+5] || trk_acking[t];
    end
  end

  wire            trk_report_due;
  wire            trk_timeout_valid;
  wire [TRK_W-1:0] trk_timeout_trk;
  wire [      5:0] trk_timeout_wait;
  wire            lb_timeout_valid;
  wire [TRK_W-1:0] lb_timeout_buf;
  wire [      5:0] lb_timeout_wait;

  /* verilator lint_off PINCONNECTEMPTY */
  cvh_tracker_timer #(
      .TRACKERS (TRACKERS),
      .TICK_LOG2(TIMEOUT_TICK_LOG2)
  ) u_timer (
      .clk          (clk),
      .rst_n        (rst_n),
      .timeout_en   (timeout_en),
      .timeout_limit(timeout_limit),
      .alloc_valid  (alloc_valid),
      .alloc_trk    (alloc_trk),
      .live         (live),
      .wait_flags   (wait_flags),
      .report_ready (1'b1),
      .report_due   (trk_report_due),
      .timeout_valid(trk_timeout_valid),
      .timeout_trk  (trk_timeout_trk),
      .timeout_wait (trk_timeout_wait)
  );

  // Detached line buffers age from their hand-off. Their reports give way to
  // the trackers' and are picked up on a later visit.
  cvh_tracker_timer #(
      .TRACKERS (LINE_BUFS),
      .TICK_LOG2(TIMEOUT_TICK_LOG2)
  ) u_lb_timer (
      .clk          (clk),
      .rst_n        (rst_n),
      .timeout_en   (timeout_en),
      .timeout_limit(timeout_limit),
      .alloc_valid  (handoff_now),
      .alloc_trk    (rel_buf),
      .live         (lb_held),
      .wait_flags   (lb_wait_flags),
      .report_ready (!trk_report_due),
      .report_due   (),
      .timeout_valid(lb_timeout_valid),
      .timeout_trk  (lb_timeout_buf),
      .timeout_wait (lb_timeout_wait)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign timeout_valid = trk_timeout_valid || lb_timeout_valid;
  wire [`CVH_TRK_W-1:0] timeout_trk_field = {{(`CVH_TRK_W - TRK_W) {1'b0}}, trk_timeout_trk};
  wire [ `CVH_LB_W-1:0] timeout_buf_field = {{(`CVH_LB_W - LB_W) {1'b0}}, lb_timeout_buf};

  assign timeout_htid  = trk_timeout_valid ? {`CVH_HTID_TRK, timeout_trk_field}
                                           : {`CVH_HTID_LB, timeout_buf_field};
  assign timeout_wait  = trk_timeout_valid ? trk_timeout_wait : lb_timeout_wait;

endmodule
