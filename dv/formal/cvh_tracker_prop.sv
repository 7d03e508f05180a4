// ============================================================================
// cvh_tracker_prop.sv
// Tracker line ownership and Grant hazard properties
// ============================================================================
`include "cvh_defs.vh"
`include "cvh_regs.vh"

`ifdef FORMAL
`define CVH_TRK_ASSUME(name, expr) name : assume property (@(posedge clk) !rst_n || (expr));
`define CVH_TRK_ASSERT(name, expr) name : assert property (@(posedge clk) !rst_n || (expr));
`define CVH_TRK_COVER(name, expr) name : cover property (@(posedge clk) rst_n && (expr));
`else
`define CVH_TRK_ASSUME(name, expr) name : assume property (@(posedge clk) disable iff (!rst_n) (expr));
`define CVH_TRK_ASSERT(name, expr) name : assert property (@(posedge clk) disable iff (!rst_n) (expr));
`define CVH_TRK_COVER(name, expr) name : cover property (@(posedge clk) disable iff (!rst_n) (expr));
`endif

module cvh_tracker_prop #(
    parameter TRACKERS  = 2,
    parameter ACKS      = 1,
    parameter LINE_BUFS = 1,
    parameter VICTIMS   = 1,
    parameter SF_SETS   = 2
) (
    input logic clk,
    input logic rst_n,

    // Ingress
    input logic                        alloc_valid,
    input logic [$clog2(TRACKERS)-1:0] alloc_trk,
    input logic [    `CVH_CLASS_W-1:0] alloc_class,
    input logic [   `CVH_REQ_OP_W-1:0] alloc_opcode,
    input logic [                 1:0] alloc_line,
    input logic                        alloc_core,
    input logic [      `CVH_TXN_W-1:0] alloc_txn,
    input logic                        alloc_resv,
    input logic                        rty_room,

    // Snoop filter pipeline
    input logic                        new_ready,
    input logic                        rep_ready,
    input logic [ $clog2(SF_SETS)-1:0] bw_set,
    input logic [$clog2(TRACKERS)-1:0] bw_trk,
    input logic                        res_valid,
    input logic [$clog2(TRACKERS)-1:0] res_trk,
    input logic                        res_wait_way,
    input logic                        res_wait_free,
    input logic                        res_wait_recall,
    input logic [((VICTIMS > 1) ? $clog2(VICTIMS) : 1)-1:0] res_wait_vic,
    input logic                        res_wait_park,
    input logic                        res_hold_way,
    input logic [ $clog2(SF_SETS)-1:0] res_set,
    input logic [                 3:0] res_way,
    input logic                        res_snp_valid,
    input logic [   `CVH_SNP_OP_W-1:0] res_snp_op,
    input logic [                 1:0] res_snp_cores,
    input logic                        res_fwd_valid,
    input logic                        res_fwd_core,
    input logic [                 1:0] res_grant,
    input logic                        res_rd_now,
    input logic                        res_rd_nofwd,
    input logic [                 1:0] res_reply,
    input logic [   `CVH_GSTATE_W-1:0] res_gstate,
    input logic                        res_dirty,
    input logic                        res_need_ack,

    // Service pulses
    input logic                                       snp_sent_valid,
    input logic [               $clog2(TRACKERS)-1:0] snp_sent_trk,
    input logic [                 `CVH_RSP_SLOTS-1:0] rsp_valid,
    input logic [                 `CVH_RSP_SLOTS-1:0] rsp_fwded,
    input logic [                 `CVH_RSP_SLOTS-1:0] ack_valid,
    input logic [`CVH_RSP_SLOTS*$clog2(TRACKERS)-1:0] rsp_trk,
    input logic [                 `CVH_RSP_SLOTS-1:0] rsp_core,
    input logic                                       drsp_valid,
    input logic [               $clog2(TRACKERS)-1:0] drsp_trk,
    input logic                                       drsp_core,
    input logic                                       rd_issue_valid,
    input logic [               $clog2(TRACKERS)-1:0] rd_issue_trk,
    input logic                                       rd_done_valid,
    input logic [               $clog2(TRACKERS)-1:0] rd_done_trk,
    input logic                                       msg_sent_valid,
    input logic [               $clog2(TRACKERS)-1:0] msg_sent_trk,
    input logic                                       fg_sent_valid,
    input logic [               $clog2(TRACKERS)-1:0] fg_sent_trk,
    input logic                                       wdata_done_valid,
    input logic [               $clog2(TRACKERS)-1:0] wdata_done_trk,
    input logic                                       timeout_en,
    input logic [          `CVH_TIMEOUT_LIMIT_W-1:0]  timeout_limit,

    // Records of the other line holders
    input logic [                    VICTIMS-1:0] vic_rec,
    input logic [                  VICTIMS*2-1:0] vic_line,
    input logic                                   rc_entry_ok,
    input logic                                   rcv_own,
    input logic [            $clog2(SF_SETS)-1:0] rcv_set,
    input logic                                   rcv_wake,
    input logic [TRACKERS*((LINE_BUFS > 1) ? $clog2(LINE_BUFS) : 1)-1:0] trk_buf,
    input logic [                  LINE_BUFS-1:0] lb_det,
    input logic [                LINE_BUFS*2-1:0] lb_line,
    input logic [                LINE_BUFS*6-1:0] lb_wait_flags,
    input logic [                           11:0] lb_bw_ways,
    input logic                                   lb_set_held,
    input logic                                   lb_free_hold,
    input logic [            $clog2(SF_SETS)-1:0] lb_free_set
);

  localparam LA_W = `CVH_LA_W;
  localparam TRK_W = $clog2(TRACKERS);
  localparam LB_W = (LINE_BUFS > 1) ? $clog2(LINE_BUFS) : 1;
  localparam VIC_W = (VICTIMS > 1) ? $clog2(VICTIMS) : 1;
  localparam ACK_W = (ACKS > 1) ? $clog2(ACKS) : 1;
  localparam SET_W = $clog2(SF_SETS);
  localparam SLOTS = `CVH_RSP_SLOTS;
  localparam MOP_W = `CVH_MRSP_OP_W;
  localparam SOP_W = `CVH_SNP_OP_W;
  localparam LINES = 4;
  localparam SET_LSB = 3;

  localparam [1:0] GRANT_NOW = 2'd1;
  localparam [1:0] GW_IDLE = 2'd0;
  localparam [1:0] GW_TRK = 2'd1;
  localparam [1:0] GW_LB = 2'd2;

  // Two tags in each of two sets: line bit 0 is set bit 0, line bit 1 is
  // the lowest tag bit
  function automatic logic [LA_W-1:0] la_of(input logic [1:0] line);
    logic [LA_W-1:0] la;
    la = '0;
    la[SET_LSB] = line[0];
    la[SET_LSB+SET_W] = line[1];
    return la;
  endfunction

  function automatic logic [SET_W-1:0] set_of(input logic [LA_W-1:0] la);
    return la[SET_LSB+:SET_W];
  endfunction

  // ==========================================================================
  // Unit
  // ==========================================================================

  logic [LA_W-1:0] alloc_la;
  assign alloc_la = la_of(alloc_line);

  logic [SLOTS*`CVH_CORE_W-1:0] rsp_src;
  always_comb begin
    for (int j = 0; j < SLOTS; j++) rsp_src[j*`CVH_CORE_W+:`CVH_CORE_W] = `CVH_CORE_W'(rsp_core[j]);
  end

  // Recall and line buffer compares at allocation. cvh_mem_rd_hit_chk and
  // cvh_victim_recall_hit_chk assert the same compares on the driving units.
  logic                 rc_alloc_hit;
  logic [VIC_W-1:0]     rc_alloc_vic;
  logic                 lb_line_hit;
  logic [ LB_W-1:0]     lb_line_idx;
  logic [ VICTIMS*LA_W-1:0] vic_la;
  logic [LINE_BUFS*LA_W-1:0] lb_la;

  always_comb begin
    rc_alloc_hit = 1'b0;
    rc_alloc_vic = '0;
    lb_line_hit  = 1'b0;
    lb_line_idx  = '0;
    for (int v = 0; v < VICTIMS; v++) begin
      vic_la[v*LA_W+:LA_W] = la_of(vic_line[v*2+:2]);
      if (vic_rec[v] && vic_line[v*2+:2] == alloc_line) begin
        rc_alloc_hit = 1'b1;
        rc_alloc_vic = VIC_W'(v);
      end
    end
    for (int b = 0; b < LINE_BUFS; b++) begin
      lb_la[b*LA_W+:LA_W] = la_of(lb_line[b*2+:2]);
      if (lb_det[b] && lb_line[b*2+:2] == alloc_line) begin
        lb_line_hit = 1'b1;
        lb_line_idx = LB_W'(b);
      end
    end
  end

  logic [                 TRACKERS-1:0] trk_free;
  logic                                 rel_valid;
  logic [                    TRK_W-1:0] rel_trk;
  logic                                 new_valid;
  logic [                    TRK_W-1:0] new_trk;
  logic                                 rep_valid;
  logic [                    TRK_W-1:0] rep_trk;
  logic [                         11:0] bw_ways;
  logic [          TRACKERS*LA_W-1:0]   trk_la;
  logic [                 TRACKERS-1:0] trk_snp_req;
  logic [   TRACKERS*`CVH_SNP_OP_W-1:0] trk_snp_op;
  logic [      TRACKERS*`CVH_CORES-1:0] trk_snp_targets;
  logic [                 TRACKERS-1:0] trk_rd_req;
  logic [                 TRACKERS-1:0] trk_msg_req;
  logic [  TRACKERS*`CVH_MRSP_OP_W-1:0] trk_msg_op;
  logic [                 TRACKERS-1:0] trk_acking;
  logic [                 TRACKERS-1:0] trk_looked;
  logic [                     ACKS-1:0] acking_valid;
  logic [              ACKS*LA_W-1:0]   acking_la;
  logic                                 det_valid;
  logic [                    TRK_W-1:0] det_trk;
  logic [           `CVH_GSTATE_W-1:0]  det_gstate;
  logic                                 bw_full;

  /* verilator lint_off PINCONNECTEMPTY */
  cvh_tracker #(
      .TRACKERS (TRACKERS),
      .VICTIMS  (VICTIMS),
      .SF_SETS  (SF_SETS),
      .ACKS     (ACKS),
      .LINE_BUFS(LINE_BUFS)
  ) u_tracker (
      .clk             (clk),
      .rst_n           (rst_n),
      .alloc_valid     (alloc_valid),
      .alloc_trk       (alloc_trk),
      .alloc_class     (alloc_class),
      .alloc_opcode    (alloc_opcode),
      .alloc_la        (alloc_la),
      .alloc_src       ({{(`CVH_CORE_W - 1) {1'b0}}, alloc_core}),
      .alloc_txn       (alloc_txn),
      .trk_free        (trk_free),
      .rel_valid       (rel_valid),
      .rel_trk         (rel_trk),
      .rel_class       (),
      .rc_alloc_hit    (rc_alloc_hit),
      .rc_alloc_vic    (rc_alloc_vic),
      .vic_recalling   (vic_rec),
      .rc_entry_ok     (rc_entry_ok),
      .new_valid       (new_valid),
      .new_ready       (new_ready),
      .new_trk         (new_trk),
      .new_opcode      (),
      .new_la          (),
      .new_src         (),
      .rep_valid       (rep_valid),
      .rep_ready       (rep_ready),
      .rep_trk         (rep_trk),
      .rep_opcode      (),
      .rep_la          (),
      .rep_src         (),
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
      .res_snp_targets ({{(`CVH_CORES - 2) {1'b0}}, res_snp_cores}),
      .res_fwd_valid   (res_fwd_valid),
      .res_fwd_core    ({{(`CVH_CORE_W - 1) {1'b0}}, res_fwd_core}),
      .res_grant       (res_grant),
      .res_rd_now      (res_rd_now),
      .res_rd_nofwd    (res_rd_nofwd),
      .res_reply       (res_reply),
      .res_gstate      (res_gstate),
      .res_dirty       (res_dirty),
      .res_need_ack    (res_need_ack),
      .trk_la          (trk_la),
      .trk_src         (),
      .trk_txn         (),
      .trk_dirty       (),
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
      .drsp_src        ({{(`CVH_CORE_W - 1) {1'b0}}, drsp_core}),
      .dfirst_valid    (1'b0),
      .dfirst_trk      ('0),
      .dfirst_src      ('0),
      .dfirst_taken    (),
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
      .trk_home        ({TRACKERS{1'b0}}),
      .trk_home_hold   ({TRACKERS{1'b0}}),
      .trk_rsp_done    (),
      .timeout_en      (timeout_en),
      .timeout_limit   (timeout_limit),
      .timeout_valid   (),
      .timeout_htid    (),
      .timeout_wait    (),
      .proto_err_valid (),
      .proto_err_count (),
      .proto_err_code  (),
      .proto_err_htid  (),
      .proto_err_data  (),
      .res_wait_park   (res_wait_park),
      .rcv_wake        (rcv_wake),
      .trk_looked      (trk_looked),
      .acking_valid    (acking_valid),
      .acking_la       (acking_la),
      .trk_buf         (trk_buf),
      .det_valid       (det_valid),
      .det_trk         (det_trk),
      .det_src         (),
      .det_txn         (),
      .det_gstate      (det_gstate),
      .det_need_ack    (),
      .det_hold        (),
      .det_set         (),
      .det_way         (),
      .lb_held         (lb_det),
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
      .rel_retry       (),
      .rel_src         (),
      .rel_txn         ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ==========================================================================
  // Entry views
  // ==========================================================================

  logic [TRACKERS-1:0] live;
  logic [TRACKERS-1:0] head;
  logic [TRACKERS-1:0] owner;
  assign live  = u_tracker.live;
  assign head  = live & ~u_tracker.u_entry.chain_reg & ~u_tracker.u_entry.wack_reg
                 & ~u_tracker.u_entry.wlb_reg & ~u_tracker.u_entry.wvic_reg;
  assign owner = head & u_tracker.u_flow.resolved_reg;

  function automatic logic [LA_W-1:0] trk_line(input int t);
    return trk_la[t*LA_W+:LA_W];
  endfunction

  function automatic logic [LA_W-1:0] ack_line(input int k);
    return acking_la[k*LA_W+:LA_W];
  endfunction

  // Lookup results that end the lookup without a wait
  logic            res_done;
  logic [LA_W-1:0] res_la;
  assign res_done = res_valid && !res_wait_way && !res_wait_free && !res_wait_recall
                    && !res_wait_park;
  assign res_la   = trk_line(int'(res_trk));

  // Holders of each line and set as seen by the recall and recovery units
  logic [  LINES-1:0] line_held;
  logic [SF_SETS-1:0] set_held;
  logic [  LINES-1:0] line_done;
  logic [SF_SETS-1:0] set_done;

  always_comb begin
    line_held = '0;
    set_held  = '0;
    line_done = '0;
    set_done  = '0;
    for (int n = 0; n < LINES; n++) begin
      for (int t = 0; t < TRACKERS; t++) begin
        if (trk_looked[t] && trk_line(t) == la_of(2'(n))) line_held[n] = 1'b1;
      end
      for (int k = 0; k < ACKS; k++) begin
        if (acking_valid[k] && ack_line(k) == la_of(2'(n))) line_held[n] = 1'b1;
      end
      for (int b = 0; b < LINE_BUFS; b++) begin
        if (lb_det[b] && lb_line[b*2+:2] == 2'(n)) line_held[n] = 1'b1;
      end
      line_done[n] = res_done && res_la == la_of(2'(n));
    end
    for (int s = 0; s < SF_SETS; s++) begin
      for (int n = 0; n < LINES; n++) begin
        if (set_of(la_of(2'(n))) == SET_W'(s)) begin
          set_held[s] = set_held[s] || line_held[n];
          set_done[s] = set_done[s] || line_done[n];
        end
      end
    end
  end

  // ==========================================================================
  // Environment model
  // ==========================================================================

  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;

  // Lookups taken by P0 and not answered, snoop answers owed, and the
  // pulses that each tracker may still receive
  logic [   TRACKERS-1:0] inflight_reg;
  logic [ TRACKERS*2-1:0] owed_reg;
  logic [   TRACKERS-1:0] ack_core_reg;
  logic [   TRACKERS-1:0] inval_reg;
  logic [   TRACKERS-1:0] sent_inval_reg;
  logic [TRACKERS*LA_W-1:0] inval_la_reg;
  logic [   TRACKERS-1:0] ack_open_reg;
  logic [   TRACKERS-1:0] ack_left_reg;
  logic [TRACKERS*LA_W-1:0] ack_la_reg;
  logic [   TRACKERS-1:0] ack_opens;
  logic [   TRACKERS-1:0] plain_answer;
  logic [   TRACKERS-1:0] fast_open_reg;
  logic [   TRACKERS-1:0] read_open_reg;
  logic [   TRACKERS-1:0] wdata_open_reg;

  // Previous cycle of the records
  logic                  det_prev_reg;
  logic [     LB_W-1:0]  det_buf_prev_reg;
  logic [      1:0]      det_line_prev_reg;
  logic [LINE_BUFS-1:0]  lb_det_prev_reg;
  logic [LINE_BUFS*2-1:0] lb_line_prev_reg;
  logic [  VICTIMS-1:0]  vic_rec_prev_reg;
  logic [VICTIMS*2-1:0]  vic_line_prev_reg;
  logic                  rcv_own_prev_reg;
  logic [    SET_W-1:0]  rcv_set_prev_reg;
  logic [    LINES-1:0]  line_done_prev_reg;
  logic [  SF_SETS-1:0]  set_done_prev_reg;

  logic [TRACKERS-1:0] take_mask;
  logic [TRACKERS-1:0] res_mask;
  logic [TRACKERS-1:0] alloc_mask;
  logic [TRACKERS-1:0] snp_mask;
  logic [TRACKERS-1:0] msg_mask;
  logic [TRACKERS-1:0] fg_mask;
  logic [TRACKERS-1:0] det_mask;
  logic [TRACKERS*2-1:0] hits;
  logic                  hits_again;
  logic [TRACKERS-1:0] ack_hits;
  logic [TRACKERS-1:0] ack_stranger;
  logic [TRACKERS-1:0] ack_twice;

  function automatic logic invalidates(input logic [SOP_W-1:0] op);
    return op == `CVH_SNP_UNIQUE_FWD || op == `CVH_SNP_INVALIDATE || op == `CVH_SNP_UNIQUE
           || op == `CVH_SNP_RECALL || op == `CVH_SNP_INV_SET;
  endfunction

  function automatic logic forwards(input logic [SOP_W-1:0] op);
    return op == `CVH_SNP_UNIQUE_FWD || op == `CVH_SNP_SHARED_FWD;
  endfunction

  always_comb begin
    take_mask  = '0;
    res_mask   = '0;
    alloc_mask = '0;
    snp_mask   = '0;
    msg_mask   = '0;
    fg_mask    = '0;
    det_mask   = '0;
    hits       = '0;
    hits_again = 1'b0;
    ack_hits   = '0;
    ack_stranger = '0;
    ack_twice  = '0;
    if (new_valid && new_ready) take_mask[new_trk] = 1'b1;
    if (rep_valid && rep_ready) take_mask[rep_trk] = 1'b1;
    if (res_valid) res_mask[res_trk] = 1'b1;
    if (alloc_valid) alloc_mask[alloc_trk] = 1'b1;
    if (snp_sent_valid) snp_mask[snp_sent_trk] = 1'b1;
    if (msg_sent_valid) msg_mask[msg_sent_trk] = 1'b1;
    if (fg_sent_valid) fg_mask[fg_sent_trk] = 1'b1;
    if (det_valid) det_mask[det_trk] = 1'b1;
    for (int t = 0; t < TRACKERS; t++) begin
      ack_opens[t] = (msg_mask[t] && trk_msg_op[t*MOP_W+:MOP_W] == `CVH_MRSP_COMP_UPG)
                     || (snp_mask[t] && forwards(trk_snp_op[t*SOP_W+:SOP_W]));
      for (int j = 0; j < SLOTS; j++) begin
        if (rsp_trk[j*TRK_W+:TRK_W] == TRK_W'(t)) begin
          if (rsp_valid[j] && hits[t*2+rsp_core[j]]) hits_again = 1'b1;
          if (rsp_valid[j]) hits[t*2+rsp_core[j]] = 1'b1;
          if (ack_valid[j] && ack_hits[t]) ack_twice[t] = 1'b1;
          if (ack_valid[j] && rsp_core[j] != ack_core_reg[t]) ack_stranger[t] = 1'b1;
          if (ack_valid[j]) ack_hits[t] = 1'b1;
        end
      end
      if (drsp_valid && drsp_trk == TRK_W'(t)) begin
        if (hits[t*2+drsp_core]) hits_again = 1'b1;
        hits[t*2+drsp_core] = 1'b1;
      end

      // An answer to a forwarding snoop that did not forward sends the
      // CompAck to the line buffer of the memory read instead
      plain_answer[t] = drsp_valid && drsp_trk == TRK_W'(t);
      for (int j = 0; j < SLOTS; j++) begin
        if (rsp_valid[j] && !rsp_fwded[j] && rsp_trk[j*TRK_W+:TRK_W] == TRK_W'(t)) begin
          plain_answer[t] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      inflight_reg   <= '0;
      owed_reg       <= '0;
      inval_reg      <= '0;
      sent_inval_reg <= '0;
      ack_open_reg   <= '0;
      ack_left_reg   <= '0;
      fast_open_reg  <= '0;
      read_open_reg  <= '0;
      wdata_open_reg <= '0;
    end else begin
      inflight_reg <= (inflight_reg | take_mask) & ~res_mask;
      for (int t = 0; t < TRACKERS; t++) begin
        logic [1:0] owed;
        owed = owed_reg[t*2+:2] & ~hits[t*2+:2];
        if (snp_mask[t]) begin
          owed = owed | trk_snp_targets[t*`CVH_CORES+:2];
          if (invalidates(trk_snp_op[t*SOP_W+:SOP_W])) begin
            inval_reg[t] <= 1'b1;
            inval_la_reg[t*LA_W+:LA_W] <= trk_line(t);
          end
        end else if (owed == 2'd0) begin
          inval_reg[t] <= 1'b0;
        end
        owed_reg[t*2+:2] <= owed;
        if (alloc_mask[t]) begin
          sent_inval_reg[t] <= 1'b0;
        end else if (snp_mask[t] && invalidates(trk_snp_op[t*SOP_W+:SOP_W])) begin
          sent_inval_reg[t] <= 1'b1;
        end

        // CompAck after CompUpgrade or after CompData forwarded by a core.
        // The core owes it until it arrives, whatever the tracker does.
        if (ack_hits[t]) begin
          ack_open_reg[t] <= 1'b0;
          ack_left_reg[t] <= 1'b0;
        end else if (ack_opens[t]) begin
          ack_open_reg[t]              <= 1'b1;
          ack_left_reg[t]              <= 1'b0;
          ack_core_reg[t]              <= u_tracker.src_reg[t*`CVH_CORE_W];
          ack_la_reg[t*LA_W+:LA_W]     <= trk_line(t);
        end else if (ack_open_reg[t] && plain_answer[t]) begin
          ack_open_reg[t] <= 1'b0;
        end else if (ack_open_reg[t] && rel_valid && rel_trk == TRK_W'(t)) begin
          ack_left_reg[t] <= 1'b1;
        end

        // Fast Grant loaded by P4 with a result that ends the lookup
        if (alloc_mask[t] || fg_mask[t]) begin
          fast_open_reg[t] <= 1'b0;
        end else if (res_mask[t] && res_done && res_grant == GRANT_NOW) begin
          fast_open_reg[t] <= 1'b1;
        end

        // Read of a tracker that has not handed off
        if (alloc_mask[t] || det_mask[t] || (rd_done_valid && rd_done_trk == TRK_W'(t))) begin
          read_open_reg[t] <= 1'b0;
        end else if (rd_issue_valid && rd_issue_trk == TRK_W'(t)) begin
          read_open_reg[t] <= 1'b1;
        end

        // WriteData after WriteDataGo
        if (alloc_mask[t] || (wdata_done_valid && wdata_done_trk == TRK_W'(t))) begin
          wdata_open_reg[t] <= 1'b0;
        end else if (msg_mask[t] && trk_msg_op[t*MOP_W+:MOP_W] == `CVH_MRSP_WDATA_GO) begin
          wdata_open_reg[t] <= 1'b1;
        end
      end
    end
  end

  logic [LA_W-1:0] det_la;
  assign det_la = trk_line(int'(det_trk));

  always_ff @(posedge clk) begin
    det_prev_reg       <= rst_n && det_valid;
    det_buf_prev_reg   <= trk_buf[det_trk*LB_W+:LB_W];
    det_line_prev_reg  <= {det_la[SET_LSB+SET_W], det_la[SET_LSB]};
    lb_det_prev_reg    <= lb_det;
    lb_line_prev_reg   <= lb_line;
    vic_rec_prev_reg   <= vic_rec;
    vic_line_prev_reg  <= vic_line;
    rcv_own_prev_reg   <= rcv_own;
    rcv_set_prev_reg   <= rcv_set;
    line_done_prev_reg <= rst_n ? line_done : '0;
    set_done_prev_reg  <= rst_n ? set_done : '0;
  end

  // ==========================================================================
  // Assumptions
  // ==========================================================================

  // Reset first, and every record of another unit starts empty
  always_comb begin
    if (!started) assume (!rst_n);
    if (!rst_n) assume (lb_det == '0 && vic_rec == '0 && !rcv_own);
  end

  // Ingress: a free tracker
  `CVH_TRK_ASSUME(m_alloc_free, !alloc_valid || trk_free[alloc_trk])

  // Snoop filter: one result per lookup taken, and the rules of a result
  // that ends the lookup
  logic res_snoops_requester;
  assign res_snoops_requester =
      (res_snp_valid && res_snp_cores[u_tracker.src_reg[res_trk*`CVH_CORE_W]])
      || (res_fwd_valid && res_fwd_core == u_tracker.src_reg[res_trk*`CVH_CORE_W]);

  `CVH_TRK_ASSUME(m_res_taken, !res_valid || inflight_reg[res_trk])
  `CVH_TRK_ASSUME(m_res_grant, !res_done || res_grant == 2'd0
                               || (!res_snp_valid && !res_fwd_valid && res_rd_now
                                   && res_reply == 2'd0 && res_need_ack))
  `CVH_TRK_ASSUME(m_res_targets, !res_done || !res_snoops_requester)
  `CVH_TRK_ASSUME(m_res_snoop_some, !res_done || !res_snp_valid || res_snp_cores != 2'd0)

  // Forwarded data makes a memory read wait for the answers
  logic res_forwards;
  assign res_forwards = res_fwd_valid || (res_snp_valid && forwards(res_snp_op));

  `CVH_TRK_ASSUME(m_res_fwd_read, !res_done || !res_forwards || !res_rd_now)
  `CVH_TRK_ASSUME(m_res_read_reply, !res_done || !(res_rd_now || res_rd_nofwd) || res_reply == 2'd0)
  `CVH_TRK_ASSUME(m_res_need_ack, !res_done || !(res_forwards || res_reply == 2'd1) || res_need_ack)
  `CVH_TRK_ASSUME(m_res_fwd_one, !res_done || !res_forwards || (res_reply == 2'd0
                                 && !(res_fwd_valid && res_snp_valid && forwards(res_snp_op))))

  // CompAck only after a completion that asks for one: CompUpgrade, or
  // CompData from a read at once or from a forwarding core
  `CVH_TRK_ASSUME(m_res_ack_comp, !res_done || !res_need_ack || res_reply == 2'd1
                                  || (res_reply == 2'd0 && (res_rd_now || res_forwards)))

  // A forward always comes with its fallback read
  `CVH_TRK_ASSUME(m_res_fwd_fallback, !res_done || !res_forwards || res_rd_nofwd)

  // Snoop unit: a snoop only on request, answers only from cores that owe
  // one, CompAck only from the core that owes it
  `CVH_TRK_ASSUME(m_snp_requested, !snp_sent_valid || trk_snp_req[snp_sent_trk])
  `CVH_TRK_ASSUME(m_rsp_slot, (rsp_valid & ack_valid) == '0)

  logic answers_over;
  logic ack_unowed;
  always_comb begin
    answers_over = hits_again;
    ack_unowed   = 1'b0;
    for (int t = 0; t < TRACKERS; t++) begin
      if ((hits[t*2+:2] & ~owed_reg[t*2+:2]) != 2'd0) answers_over = 1'b1;
      if (ack_twice[t] || ack_stranger[t]) ack_unowed = 1'b1;
      if (ack_hits[t] && !ack_open_reg[t]) ack_unowed = 1'b1;
    end
  end

  `CVH_TRK_ASSUME(m_rsp_owed, !answers_over)
  `CVH_TRK_ASSUME(m_ack_owed, !ack_unowed)

  // Egress: a message only on request, a fast Grant only for its result
  `CVH_TRK_ASSUME(m_msg_requested, !msg_sent_valid || trk_msg_req[msg_sent_trk])
  `CVH_TRK_ASSUME(m_fast_result, !fg_sent_valid || (!trk_acking[fg_sent_trk]
                                  && (fast_open_reg[fg_sent_trk]
                                      || (res_done && res_trk == fg_sent_trk
                                          && res_grant == GRANT_NOW))))
  `CVH_TRK_ASSUME(m_rsp_one, !(msg_sent_valid && fg_sent_valid))

  // Memory port and victim unit
  `CVH_TRK_ASSUME(m_read_requested, !rd_issue_valid || trk_rd_req[rd_issue_trk])
  `CVH_TRK_ASSUME(m_read_done, !rd_done_valid || read_open_reg[rd_done_trk])
  `CVH_TRK_ASSUME(m_wdata_done, !wdata_done_valid || wdata_open_reg[wdata_done_trk])

  // Line buffers: detached exactly by a hand-off, with the tracker's line,
  // and never handed a second transaction while detached
  logic lb_rule;
  always_comb begin
    lb_rule = 1'b1;
    for (int b = 0; b < LINE_BUFS; b++) begin
      if (det_prev_reg && det_buf_prev_reg == LB_W'(b)) begin
        if (!lb_det[b] || lb_line[b*2+:2] != det_line_prev_reg) lb_rule = 1'b0;
      end else if (lb_det[b] && !(lb_det_prev_reg[b] && lb_line[b*2+:2] == lb_line_prev_reg[b*2+:2])) begin
        lb_rule = 1'b0;
      end
    end
  end

  `CVH_TRK_ASSUME(m_lb_handoff, lb_rule)
  `CVH_TRK_ASSUME(m_lb_free, !det_valid || !lb_det[trk_buf[det_trk*LB_W+:LB_W]])

  // Buffer and victim numbers name existing entries
  logic index_range;
  always_comb begin
    index_range = !res_valid || int'(res_wait_vic) < VICTIMS;
    for (int t = 0; t < TRACKERS; t++) begin
      if (int'(trk_buf[t*LB_W+:LB_W]) >= LINE_BUFS) index_range = 1'b0;
    end
  end

  `CVH_TRK_ASSUME(m_index_range, index_range)

  // Recalls: a recall of a line starts only when no looked-up tracker,
  // CompAck entry or line buffer holds it and no lookup ended on it in the
  // cycle before, and a lookup of a recalling line always waits
  logic vic_rule;
  logic res_recalling;
  always_comb begin
    vic_rule      = 1'b1;
    res_recalling = 1'b0;
    for (int v = 0; v < VICTIMS; v++) begin
      if (vic_rec[v] && vic_rec_prev_reg[v] && vic_line[v*2+:2] != vic_line_prev_reg[v*2+:2]) begin
        vic_rule = 1'b0;
      end
      if (vic_rec[v] && !vic_rec_prev_reg[v]
          && (line_held[vic_line[v*2+:2]] || line_done_prev_reg[vic_line[v*2+:2]])) begin
        vic_rule = 1'b0;
      end
      if (vic_rec[v] && la_of(vic_line[v*2+:2]) == res_la) res_recalling = 1'b1;
    end
  end

  `CVH_TRK_ASSUME(m_recall_start, vic_rule)
  `CVH_TRK_ASSUME(m_recall_waits, !res_done || !res_recalling)

  // Set recovery: the set is taken by the same rule, and a lookup of a set
  // past its drain is parked
  `CVH_TRK_ASSUME(m_recover_set, !(rcv_own && rcv_own_prev_reg) || rcv_set == rcv_set_prev_reg)
  `CVH_TRK_ASSUME(m_recover_start, !(rcv_own && !rcv_own_prev_reg)
                                   || !(set_held[rcv_set] || set_done_prev_reg[rcv_set]))
  logic res_parked;
  assign res_parked = rcv_own && set_of(res_la) == rcv_set;

  `CVH_TRK_ASSUME(m_recover_parks, !res_done || !res_parked)

  // ==========================================================================
  // Line ownership
  // ==========================================================================

  logic clash_head;
  logic clash_lb;
  logic clash_recall;
  logic clash_recover;

  always_comb begin
    clash_head    = 1'b0;
    clash_lb      = 1'b0;
    clash_recall  = 1'b0;
    clash_recover = 1'b0;
    for (int a = 0; a < TRACKERS; a++) begin
      for (int b = a + 1; b < TRACKERS; b++) begin
        if (head[a] && head[b] && trk_line(a) == trk_line(b)) clash_head = 1'b1;
      end
      for (int k = 0; k < ACKS; k++) begin
        if (head[a] && acking_valid[k] && trk_line(a) == ack_line(k)) clash_head = 1'b1;
      end
    end
    for (int k = 0; k < ACKS; k++) begin
      for (int j = k + 1; j < ACKS; j++) begin
        if (acking_valid[k] && acking_valid[j] && ack_line(k) == ack_line(j)) clash_head = 1'b1;
      end
    end

    // Detached line buffers
    for (int b = 0; b < LINE_BUFS; b++) begin
      if (lb_det[b]) begin
        for (int a = 0; a < TRACKERS; a++) begin
          if (head[a] && trk_line(a) == lb_la[b*LA_W+:LA_W]) clash_lb = 1'b1;
        end
        for (int k = 0; k < ACKS; k++) begin
          if (acking_valid[k] && ack_line(k) == lb_la[b*LA_W+:LA_W]) clash_lb = 1'b1;
        end
      end
    end

    // Recalling victim entries
    for (int v = 0; v < VICTIMS; v++) begin
      if (vic_rec[v]) begin
        for (int a = 0; a < TRACKERS; a++) begin
          if (owner[a] && trk_line(a) == vic_la[v*LA_W+:LA_W]) clash_recall = 1'b1;
        end
        for (int k = 0; k < ACKS; k++) begin
          if (acking_valid[k] && ack_line(k) == vic_la[v*LA_W+:LA_W]) clash_recall = 1'b1;
        end
      end
    end

    // A set past the drain of its recovery
    if (rcv_own) begin
      for (int a = 0; a < TRACKERS; a++) begin
        if (owner[a] && set_of(trk_line(a)) == rcv_set) clash_recover = 1'b1;
      end
      for (int k = 0; k < ACKS; k++) begin
        if (acking_valid[k] && set_of(ack_line(k)) == rcv_set) clash_recover = 1'b1;
      end
    end
  end

  `CVH_TRK_ASSERT(a_one_head, !clash_head)
  `CVH_TRK_ASSERT(a_head_lb, !clash_lb)
  `CVH_TRK_ASSERT(a_head_recall, !clash_recall)
  `CVH_TRK_ASSERT(a_head_recover, !clash_recover)

  // A line stays held from the completion that asks for a CompAck until the
  // CompAck arrives, also once its tracker has been released
  logic ack_line_taken;
  logic ack_twice_open;
  always_comb begin
    ack_line_taken = 1'b0;
    ack_twice_open = 1'b0;
    for (int t = 0; t < TRACKERS; t++) begin
      if (ack_open_reg[t] && ack_opens[t]) ack_twice_open = 1'b1;
      for (int e = 0; e < TRACKERS; e++) begin
        if (ack_open_reg[t] && head[e] && trk_line(e) == ack_la_reg[t*LA_W+:LA_W]
            && (e != t || ack_left_reg[t])) begin
          ack_line_taken = 1'b1;
        end
      end
    end
  end

  `CVH_TRK_ASSERT(a_ack_line_held, !ack_line_taken)
  `CVH_TRK_ASSERT(a_ack_one_open, !ack_twice_open)

  // ==========================================================================
  // Grant hazard
  // ==========================================================================

  // One Grant window per line, opened by the acceptance of the Grant. It
  // follows the transaction from its tracker to the line buffer of the
  // hand-off and closes when that buffer frees, which it does only after
  // the CompAck.
  logic [LINES*2-1:0]     gw_phase_reg;
  logic [LINES*TRK_W-1:0] gw_trk_reg;
  logic [LINES*LB_W-1:0]  gw_buf_reg;

  logic [TRACKERS-1:0] grant_sent;
  always_comb begin
    grant_sent = fg_mask;
    if (msg_sent_valid && trk_msg_op[msg_sent_trk*MOP_W+:MOP_W] == `CVH_MRSP_GRANT) begin
      grant_sent = grant_sent | msg_mask;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      gw_phase_reg <= '0;
    end else begin
      for (int n = 0; n < LINES; n++) begin
        logic [1:0] phase;
        logic [TRK_W-1:0] owner_trk;
        phase     = gw_phase_reg[n*2+:2];
        owner_trk = gw_trk_reg[n*TRK_W+:TRK_W];
        if (phase == GW_TRK && det_mask[owner_trk]) begin
          gw_phase_reg[n*2+:2]      <= GW_LB;
          gw_buf_reg[n*LB_W+:LB_W]  <= trk_buf[owner_trk*LB_W+:LB_W];
        end else if (phase == GW_TRK && rel_valid && rel_trk == owner_trk) begin
          gw_phase_reg[n*2+:2] <= GW_IDLE;
        end else if (phase == GW_LB && !lb_det[gw_buf_reg[n*LB_W+:LB_W]]
                     && !(det_prev_reg && det_buf_prev_reg == gw_buf_reg[n*LB_W+:LB_W])) begin
          gw_phase_reg[n*2+:2] <= GW_IDLE;
        end
        for (int t = 0; t < TRACKERS; t++) begin
          if (grant_sent[t] && trk_line(t) == la_of(2'(n))) begin
            gw_phase_reg[n*2+:2]        <= GW_TRK;
            gw_trk_reg[n*TRK_W+:TRK_W]  <= TRK_W'(t);
          end
        end
      end
    end
  end

  logic grant_other_head;
  logic grant_snoop;
  logic grant_msg;
  logic grant_twice;
  logic grant_left;

  always_comb begin
    grant_other_head = 1'b0;
    grant_snoop      = 1'b0;
    grant_msg        = 1'b0;
    grant_twice      = 1'b0;
    grant_left       = 1'b0;
    for (int n = 0; n < LINES; n++) begin
      logic [1:0] phase;
      logic [TRK_W-1:0] owner_trk;
      phase     = gw_phase_reg[n*2+:2];
      owner_trk = gw_trk_reg[n*TRK_W+:TRK_W];
      if (phase != GW_IDLE) begin
        for (int t = 0; t < TRACKERS; t++) begin
          logic own;
          own = phase == GW_TRK && owner_trk == TRK_W'(t);
          if (trk_line(t) == la_of(2'(n))) begin
            if (head[t] && !own) grant_other_head = 1'b1;
            if (trk_snp_req[t]) grant_snoop = 1'b1;
            if ((trk_msg_req[t] || det_mask[t] || grant_sent[t]) && !own) grant_msg = 1'b1;
            if (grant_sent[t]) grant_twice = 1'b1;
          end
        end
        for (int k = 0; k < ACKS; k++) begin
          if (acking_valid[k] && ack_line(k) == la_of(2'(n))) grant_other_head = 1'b1;
        end
        if (phase == GW_TRK && rel_valid && rel_trk == owner_trk) begin
          grant_left = 1'b1;
        end
      end
    end
  end

  `CVH_TRK_ASSERT(a_grant_one_head, !grant_other_head)
  `CVH_TRK_ASSERT(a_grant_no_snoop, !grant_snoop)
  `CVH_TRK_ASSERT(a_grant_no_msg, !grant_msg && !grant_twice)
  `CVH_TRK_ASSERT(a_grant_handoff, !grant_left)

  // The line buffer sends CompData only after the hand-off, so the hand-off
  // must wait for the Grant to be accepted
  logic handoff_early;
  always_comb begin
    handoff_early = 1'b0;
    for (int t = 0; t < TRACKERS; t++) begin
      if (det_mask[t] && (fast_open_reg[t] || (trk_msg_req[t]
                                               && trk_msg_op[t*MOP_W+:MOP_W] == `CVH_MRSP_GRANT))) begin
        handoff_early = 1'b1;
      end
    end
  end

  `CVH_TRK_ASSERT(a_handoff_after_grant, !handoff_early)

  // ==========================================================================
  // Exclusive grants
  // ==========================================================================

  logic excl_early;
  always_comb begin
    excl_early = 1'b0;
    for (int e = 0; e < TRACKERS; e++) begin
      logic [MOP_W-1:0] op;
      logic exclusive;
      op = trk_msg_op[e*MOP_W+:MOP_W];
      exclusive = (trk_msg_req[e] && (op == `CVH_MRSP_GRANT || op == `CVH_MRSP_COMP_UPG))
                  || (det_mask[e] && (det_gstate == `CVH_GSTATE_E || det_gstate == `CVH_GSTATE_M))
                  || fg_mask[e];
      for (int t = 0; t < TRACKERS; t++) begin
        if (exclusive && inval_reg[t] && owed_reg[t*2+:2] != 2'd0
            && inval_la_reg[t*LA_W+:LA_W] == trk_line(e)) begin
          excl_early = 1'b1;
        end
      end
    end
  end

  `CVH_TRK_ASSERT(a_excl_after_inval, !excl_early)

  // Lookups are offered once per wait
  `CVH_TRK_ASSERT(a_lookup_once, (take_mask & inflight_reg) == '0)

  // ==========================================================================
  // Entry invariants
  // ==========================================================================

  logic [  TRACKERS-1:0] valid;
  logic [  TRACKERS-1:0] chain;
  logic [  TRACKERS-1:0] tail;
  logic [  TRACKERS-1:0] root;
  logic [  TRACKERS-1:0] waiting;
  assign valid   = u_tracker.u_entry.valid_reg;
  assign chain   = u_tracker.u_entry.chain_reg;
  assign tail    = u_tracker.u_entry.tail_reg;
  assign root    = live & ~chain;
  assign waiting = chain | u_tracker.u_entry.wack_reg | u_tracker.u_entry.wlb_reg
                   | u_tracker.u_entry.wvic_reg;

  logic inv_tail;
  logic inv_chain;
  logic inv_root;
  logic inv_wait;
  logic inv_holder;

  always_comb begin
    inv_tail   = 1'b1;
    inv_chain  = 1'b1;
    inv_root   = 1'b1;
    inv_wait   = 1'b1;
    inv_holder = 1'b1;
    for (int a = 0; a < TRACKERS; a++) begin
      logic [TRK_W-1:0] pred;
      pred = u_tracker.u_entry.pred_reg[a*TRK_W+:TRK_W];
      for (int b = 0; b < TRACKERS; b++) begin
        if (a != b && live[a] && live[b] && trk_line(a) == trk_line(b)) begin
          if (tail[a] && tail[b]) inv_tail = 1'b0;
          if (root[a] && root[b]) inv_root = 1'b0;
        end
        if (a != b && valid[a] && valid[b] && chain[a] && chain[b]
            && pred == u_tracker.u_entry.pred_reg[b*TRK_W+:TRK_W]) begin
          inv_chain = 1'b0;
        end
      end
      if (valid[a] && chain[a] && (pred == TRK_W'(a) || !valid[pred] || tail[pred]
                                   || trk_line(int'(pred)) != trk_line(a))) begin
        inv_chain = 1'b0;
      end
      if (valid[a] && waiting[a] && (u_tracker.u_flow.resolved_reg[a] || inflight_reg[a])) begin
        inv_wait = 1'b0;
      end

      // A CompAck entry or detached buffer of the line is what its root waits for
      for (int k = 0; k < ACKS; k++) begin
        if (acking_valid[k] && root[a] && trk_line(a) == ack_line(k)
            && !(u_tracker.u_entry.wack_reg[a]
                 && u_tracker.u_entry.wack_idx_reg[a*ACK_W+:ACK_W] == ACK_W'(k))) begin
          inv_holder = 1'b0;
        end
      end
      for (int b = 0; b < LINE_BUFS; b++) begin
        if (lb_det[b] && root[a] && trk_line(a) == lb_la[b*LA_W+:LA_W]
            && !(u_tracker.u_entry.wlb_reg[a]
                 && u_tracker.u_entry.wlb_idx_reg[a*LB_W+:LB_W] == LB_W'(b))) begin
          inv_holder = 1'b0;
        end
      end
    end
  end

  // Every chain ends at an entry that is not chained, within the tracker
  // count, and a chained entry has no other wait
  logic inv_acyclic;
  logic inv_wait_line;
  always_comb begin
    inv_acyclic   = 1'b1;
    inv_wait_line = 1'b1;
    for (int a = 0; a < TRACKERS; a++) begin
      logic [TRK_W-1:0] walk;
      logic             ended;
      walk  = TRK_W'(a);
      ended = !chain[a];
      for (int step = 0; step < TRACKERS; step++) begin
        if (!ended) begin
          walk  = u_tracker.u_entry.pred_reg[walk*TRK_W+:TRK_W];
          ended = !chain[walk] || !valid[walk];
        end
      end
      if (valid[a] && !ended) inv_acyclic = 1'b0;
      if (valid[a] && chain[a] && (u_tracker.u_entry.wack_reg[a] || u_tracker.u_entry.wlb_reg[a]
                                   || u_tracker.u_entry.wvic_reg[a])) begin
        inv_wait_line = 1'b0;
      end
      for (int k = 0; k < ACKS; k++) begin
        if (valid[a] && u_tracker.u_entry.wack_reg[a] && acking_valid[k]
            && u_tracker.u_entry.wack_idx_reg[a*ACK_W+:ACK_W] == ACK_W'(k)
            && ack_line(k) != trk_line(a)) begin
          inv_wait_line = 1'b0;
        end
      end
      for (int b = 0; b < LINE_BUFS; b++) begin
        if (valid[a] && u_tracker.u_entry.wlb_reg[a] && lb_det[b]
            && u_tracker.u_entry.wlb_idx_reg[a*LB_W+:LB_W] == LB_W'(b)
            && lb_la[b*LA_W+:LA_W] != trk_line(a)) begin
          inv_wait_line = 1'b0;
        end
      end
    end
  end

  `CVH_TRK_ASSERT(a_inv_acyclic, inv_acyclic)
  `CVH_TRK_ASSERT(a_inv_wait_line, inv_wait_line)
  `CVH_TRK_ASSERT(a_inv_tail, inv_tail)
  `CVH_TRK_ASSERT(a_inv_chain, inv_chain)
  `CVH_TRK_ASSERT(a_inv_root, inv_root)
  `CVH_TRK_ASSERT(a_inv_wait, inv_wait)
  `CVH_TRK_ASSERT(a_inv_holder, inv_holder)

  // ==========================================================================
  // Flow invariants
  // ==========================================================================

  logic [      TRACKERS-1:0] resolved;
  logic [      TRACKERS-1:0] snp_req;
  logic [      TRACKERS-1:0] fwd_pend;
  logic [      TRACKERS-1:0] rd_req;
  logic [      TRACKERS-1:0] rd_wait;
  logic [      TRACKERS-1:0] rd_busy;
  logic [      TRACKERS-1:0] lb_read;
  logic [      TRACKERS-1:0] msg_req;
  logic [      TRACKERS-1:0] upg_wait;
  logic [      TRACKERS-1:0] comp_wait;
  logic [      TRACKERS-1:0] ack_wait;
  logic [      TRACKERS-1:0] comp_out;
  logic [      TRACKERS-1:0] fast_wait;
  logic [TRACKERS*MOP_W-1:0] msg_op;
  logic [TRACKERS*SOP_W-1:0] snp_op;
  assign resolved  = u_tracker.u_flow.resolved_reg;
  assign snp_req   = u_tracker.u_flow.snp_req_reg;
  assign fwd_pend  = u_tracker.u_flow.fwd_pend_reg;
  assign rd_req    = u_tracker.u_flow.rd_req_reg;
  assign rd_wait   = u_tracker.u_flow.rd_wait_reg;
  assign rd_busy   = u_tracker.u_flow.rd_busy_reg;
  assign lb_read   = u_tracker.u_flow.lb_reg;
  assign msg_req   = u_tracker.u_flow.msg_req_reg;
  assign upg_wait  = u_tracker.u_flow.upg_wait_reg;
  assign comp_wait = u_tracker.u_flow.comp_wait_reg;
  assign ack_wait  = u_tracker.u_flow.ack_wait_reg;
  assign comp_out  = u_tracker.u_flow.comp_out_reg;
  assign fast_wait = u_tracker.u_flow.fast_wait_reg;
  assign msg_op    = u_tracker.u_flow.msg_op_reg;
  assign snp_op    = u_tracker.u_flow.snp_op_reg;

  // Each entry is in at most one step of its lookup, and a free entry in none
  logic [TRACKERS-1:0] offered;
  logic                inv_state_one;
  logic                inv_state_free;

  always_comb begin
    offered = '0;
    if (u_tracker.new_valid_reg) offered[u_tracker.new_trk_reg] = 1'b1;
    inv_state_one  = 1'b1;
    inv_state_free = 1'b1;
    for (int a = 0; a < TRACKERS; a++) begin
      logic [12:0] step;
      step = {u_tracker.u_entry.retry_reg[a], chain[a], u_tracker.u_entry.wack_reg[a],
              u_tracker.u_entry.wlb_reg[a], u_tracker.u_entry.wvic_reg[a],
              u_tracker.u_entry.wway_reg[a], u_tracker.u_entry.wfree_reg[a],
              u_tracker.u_entry.park_reg[a], u_tracker.u_entry.pend_reg[a], offered[a],
              u_tracker.rep_valid_reg && u_tracker.rep_trk_reg == TRK_W'(a), inflight_reg[a],
              resolved[a]};
      if ((step & (step - 13'd1)) != 13'd0) inv_state_one = 1'b0;
      if (!valid[a] && step != '0) inv_state_free = 1'b0;
    end
  end

  `CVH_TRK_ASSERT(a_inv_state_one, inv_state_one)
  `CVH_TRK_ASSERT(a_inv_state_free, inv_state_free)

  // Service requests and waits start only with the lookup result
  logic inv_flow_idle;
  always_comb begin
    inv_flow_idle = 1'b1;
    for (int a = 0; a < TRACKERS; a++) begin
      if (!resolved[a] && (snp_req[a] || fwd_pend[a] || rd_wait[a] || rd_req[a] || rd_busy[a]
                           || lb_read[a] || msg_req[a] || upg_wait[a] || comp_wait[a]
                           || ack_wait[a] || comp_out[a] || fast_wait[a])) begin
        inv_flow_idle = 1'b0;
      end
      if (valid[a] && resolved[a] && !u_tracker.u_entry.looked_reg[a]) inv_flow_idle = 1'b0;
      if (fast_open_reg[a] != fast_wait[a]) inv_flow_idle = 1'b0;
    end
  end

  `CVH_TRK_ASSERT(a_inv_flow_idle, inv_flow_idle)

  // An issued read fills the requester's own buffer
  logic inv_read;
  always_comb begin
    inv_read = 1'b1;
    for (int a = 0; a < TRACKERS; a++) begin
      if (read_open_reg[a] && (!valid[a] || !rd_busy[a] || !lb_read[a])) inv_read = 1'b0;
      if ((rd_busy[a] && !lb_read[a]) || (rd_req[a] && rd_wait[a])) inv_read = 1'b0;
    end
  end

  `CVH_TRK_ASSERT(a_inv_read, inv_read)

  // A Grant, fast or not, reads the line and has no snoop and no other reply
  logic inv_grant_alone;
  always_comb begin
    inv_grant_alone = 1'b1;
    for (int a = 0; a < TRACKERS; a++) begin
      if ((fast_open_reg[a] || (msg_req[a] && msg_op[a*MOP_W+:MOP_W] == `CVH_MRSP_GRANT))
          && (!(rd_req[a] || lb_read[a]) || snp_req[a] || fwd_pend[a] || rd_wait[a]
              || owed_reg[a*2+:2] != 2'd0 || upg_wait[a] || comp_wait[a])) begin
        inv_grant_alone = 1'b0;
      end
      if (fast_open_reg[a] && msg_req[a]) inv_grant_alone = 1'b0;
    end
  end

  `CVH_TRK_ASSERT(a_inv_grant_alone, inv_grant_alone)

  // Replies of the home come one at a time, and a write reads nothing
  logic inv_reply;
  always_comb begin
    inv_reply = 1'b1;
    for (int a = 0; a < TRACKERS; a++) begin
      logic upgrade;
      upgrade = upg_wait[a] || (msg_req[a] && msg_op[a*MOP_W+:MOP_W] == `CVH_MRSP_COMP_UPG);
      if (msg_req[a] && msg_op[a*MOP_W+:MOP_W] > `CVH_MRSP_WDATA_GO) inv_reply = 1'b0;
      if (upg_wait[a] && (comp_wait[a] || msg_req[a])) inv_reply = 1'b0;
      if (comp_wait[a] && msg_req[a] && msg_op[a*MOP_W+:MOP_W] != `CVH_MRSP_WDATA_GO) begin
        inv_reply = 1'b0;
      end
      if (comp_wait[a] && (rd_req[a] || lb_read[a] || rd_wait[a] || rd_busy[a])) inv_reply = 1'b0;
      if (upgrade && (!ack_wait[a] || rd_req[a] || lb_read[a] || rd_wait[a] || comp_out[a])) begin
        inv_reply = 1'b0;
      end
      if (msg_req[a] && msg_op[a*MOP_W+:MOP_W] == `CVH_MRSP_COMP_UPG
          && (snp_req[a] || owed_reg[a*2+:2] != 2'd0)) begin
        inv_reply = 1'b0;
      end
    end
  end

  `CVH_TRK_ASSERT(a_inv_reply, inv_reply)

  // A forward is the only source of the data and asks for CompAck
  logic inv_forward;
  always_comb begin
    inv_forward = 1'b1;
    for (int a = 0; a < TRACKERS; a++) begin
      if (((snp_req[a] && forwards(snp_op[a*SOP_W+:SOP_W])) || fwd_pend[a])
          && (!ack_wait[a] || rd_req[a] || lb_read[a] || msg_req[a] || upg_wait[a]
              || comp_wait[a] || fast_wait[a] || comp_out[a])) begin
        inv_forward = 1'b0;
      end
      if (fwd_pend[a] && snp_req[a] && forwards(snp_op[a*SOP_W+:SOP_W])) inv_forward = 1'b0;
    end
  end

  `CVH_TRK_ASSERT(a_inv_forward, inv_forward)

  // Answers owed to an entry are its snoop targets once the snoop is out
  logic inv_owed;
  always_comb begin
    inv_owed = 1'b1;
    for (int t = 0; t < TRACKERS; t++) begin
      logic                  open;
      logic [`CVH_CORES-1:0] targets;
      open    = valid[t] && resolved[t] && !snp_req[t];
      targets = u_tracker.u_flow.targets_reg[t*`CVH_CORES+:`CVH_CORES];
      if (owed_reg[t*2+:2] != 2'd0 && !open) inv_owed = 1'b0;
      if (open && targets != `CVH_CORES'(owed_reg[t*2+:2])) inv_owed = 1'b0;
      if (valid[t] && resolved[t] && targets[`CVH_CORES-1:2] != '0) inv_owed = 1'b0;
      if (valid[t] && snp_req[t] && targets == '0) inv_owed = 1'b0;
      if (owed_reg[t*2+:2] != 2'd0 && inval_reg[t] && inval_la_reg[t*LA_W+:LA_W] != trk_line(t)) begin
        inv_owed = 1'b0;
      end
    end
  end

  `CVH_TRK_ASSERT(a_inv_owed, inv_owed)

  // An owed CompAck of a live entry is the one its flow waits for
  logic inv_ack_owed;
  always_comb begin
    inv_ack_owed = 1'b1;
    for (int t = 0; t < TRACKERS; t++) begin
      if (ack_open_reg[t] && !ack_left_reg[t]
          && (!valid[t] || !resolved[t] || !comp_out[t] || !ack_wait[t] || snp_req[t]
              || fwd_pend[t] || lb_read[t] || rd_req[t] || ack_la_reg[t*LA_W+:LA_W] != trk_line(t)
              || u_tracker.src_reg[t*`CVH_CORE_W+:`CVH_CORE_W] != `CVH_CORE_W'(ack_core_reg[t]))) begin
        inv_ack_owed = 1'b0;
      end
    end
  end

  `CVH_TRK_ASSERT(a_inv_ack_owed, inv_ack_owed)

  // A CompAck table entry is the one record of its tracker's owed CompAck.
  // An entry that no core owes a CompAck is allowed, because the wrapper
  // lets a core mark an answer to a snoop that forwards nothing as forwarded.
  logic inv_ack_entry;
  always_comb begin
    inv_ack_entry = 1'b1;
    for (int t = 0; t < TRACKERS; t++) begin
      logic held;
      held = 1'b0;
      for (int k = 0; k < ACKS; k++) begin
        if (acking_valid[k] && u_tracker.u_ack.trk_reg[k*TRK_W+:TRK_W] == TRK_W'(t)) begin
          if (held || (ack_open_reg[t]
                       && (!(ack_left_reg[t] || (rel_valid && rel_trk == TRK_W'(t)))
                           || ack_la_reg[t*LA_W+:LA_W] != ack_line(k)
                           || u_tracker.u_ack.src_reg[k*`CVH_CORE_W+:`CVH_CORE_W]
                              != `CVH_CORE_W'(ack_core_reg[t])))) begin
            inv_ack_entry = 1'b0;
          end
          held = 1'b1;
        end
      end
      if (held != trk_acking[t] || (held && owed_reg[t*2+:2] != 2'd0)) inv_ack_entry = 1'b0;
      if (ack_open_reg[t] && ack_left_reg[t] && !held) inv_ack_entry = 1'b0;
    end
  end

  `CVH_TRK_ASSERT(a_inv_ack_entry, inv_ack_entry)

  // The tail of a line is the entry that nothing is chained behind
  logic inv_tail_last;
  always_comb begin
    inv_tail_last = 1'b1;
    for (int a = 0; a < TRACKERS; a++) begin
      logic followed;
      followed = 1'b0;
      for (int b = 0; b < TRACKERS; b++) begin
        if (valid[b] && chain[b] && u_tracker.u_entry.pred_reg[b*TRK_W+:TRK_W] == TRK_W'(a)) begin
          followed = 1'b1;
        end
      end
      if (valid[a] && tail[a] == followed) inv_tail_last = 1'b0;
    end
  end

  `CVH_TRK_ASSERT(a_inv_tail_last, inv_tail_last)

  // Every recorded address is one of the modelled lines
  function automatic logic modelled(input logic [LA_W-1:0] la);
    return la == la_of({la[SET_LSB+SET_W], la[SET_LSB]});
  endfunction

  logic inv_lines;
  always_comb begin
    inv_lines = 1'b1;
    for (int t = 0; t < TRACKERS; t++) begin
      if (valid[t] && !modelled(trk_line(t))) inv_lines = 1'b0;
      if (ack_open_reg[t] && !modelled(ack_la_reg[t*LA_W+:LA_W])) inv_lines = 1'b0;
      if (inval_reg[t] && !modelled(inval_la_reg[t*LA_W+:LA_W])) inv_lines = 1'b0;
    end
    for (int k = 0; k < ACKS; k++) begin
      if (acking_valid[k] && !modelled(ack_line(k))) inv_lines = 1'b0;
    end
  end

  `CVH_TRK_ASSERT(a_inv_lines, inv_lines)

  // A Grant window belongs to a looked-up entry of its line with its Grant out
  // and its read pending, or to a detached buffer of the line
  logic inv_window;
  always_comb begin
    inv_window = 1'b1;
    for (int n = 0; n < LINES; n++) begin
      logic [      1:0] phase;
      logic [TRK_W-1:0] owner_trk;
      logic [ LB_W-1:0] owner_buf;
      phase     = gw_phase_reg[n*2+:2];
      owner_trk = gw_trk_reg[n*TRK_W+:TRK_W];
      owner_buf = gw_buf_reg[n*LB_W+:LB_W];
      if (phase == GW_TRK
          && (!valid[owner_trk] || !resolved[owner_trk] || trk_line(int'(owner_trk)) != la_of(2'(n))
              || fast_open_reg[owner_trk] || !(lb_read[owner_trk] || rd_req[owner_trk])
              || snp_req[owner_trk] || owed_reg[owner_trk*2+:2] != 2'd0 || trk_acking[owner_trk]
              || (msg_req[owner_trk] && msg_op[owner_trk*MOP_W+:MOP_W] == `CVH_MRSP_GRANT))) begin
        inv_window = 1'b0;
      end
      if (phase == GW_LB && (int'(owner_buf) >= LINE_BUFS
                             || (lb_det[owner_buf] && lb_line[owner_buf*2+:2] != 2'(n)))) begin
        inv_window = 1'b0;
      end
      if (phase == 2'd3) inv_window = 1'b0;
    end
    if (det_prev_reg && int'(det_buf_prev_reg) >= LINE_BUFS) inv_window = 1'b0;
  end

  `CVH_TRK_ASSERT(a_inv_window, inv_window)

  // Detached line buffers hold distinct lines
  logic inv_lb_lines;
  always_comb begin
    inv_lb_lines = 1'b1;
    for (int b = 0; b < LINE_BUFS; b++) begin
      for (int c = b + 1; c < LINE_BUFS; c++) begin
        if (lb_det[b] && lb_det[c] && lb_line[b*2+:2] == lb_line[c*2+:2]) inv_lb_lines = 1'b0;
      end
    end
  end

  `CVH_TRK_ASSERT(a_inv_lb_lines, inv_lb_lines)

  // A tracker with a CompAck entry has sent nothing of its next transaction
  // once its release has cleared the flow
  logic inv_ack_quiet;
  always_comb begin
    inv_ack_quiet = 1'b1;
    for (int t = 0; t < TRACKERS; t++) begin
      if (trk_acking[t] && !(rel_valid && rel_trk == TRK_W'(t))
          && (comp_out[t] || u_tracker.u_flow.fwd_seen_reg[t])) begin
        inv_ack_quiet = 1'b0;
      end
    end
  end

  `CVH_TRK_ASSERT(a_inv_ack_quiet, inv_ack_quiet)

  // A lookup that asks for CompAck has its completion out or pending, or
  // reads into the line buffer
  logic inv_ack_path;
  always_comb begin
    inv_ack_path = 1'b1;
    for (int t = 0; t < TRACKERS; t++) begin
      if (valid[t] && resolved[t] && ack_wait[t]
          && !(comp_out[t] || upg_wait[t] || rd_req[t] || lb_read[t] || fwd_pend[t]
               || (msg_req[t] && msg_op[t*MOP_W+:MOP_W] == `CVH_MRSP_COMP_UPG)
               || (snp_req[t] && forwards(snp_op[t*SOP_W+:SOP_W])))) begin
        inv_ack_path = 1'b0;
      end
    end
  end

  `CVH_TRK_ASSERT(a_inv_ack_path, inv_ack_path)

  // A forwarding snoop that is out and still owed its answer has marked its
  // completion as sent
  logic inv_fwd_out;
  always_comb begin
    inv_fwd_out = 1'b1;
    for (int t = 0; t < TRACKERS; t++) begin
      if (valid[t] && resolved[t] && !snp_req[t] && owed_reg[t*2+:2] != 2'd0
          && forwards(snp_op[t*SOP_W+:SOP_W]) && !comp_out[t]) begin
        inv_fwd_out = 1'b0;
      end
    end
  end

  `CVH_TRK_ASSERT(a_inv_fwd_out, inv_fwd_out)

  // ==========================================================================
  // Reachability
  // ==========================================================================

  logic [LINES-1:0] gw_done_seen_reg;
  logic [LINES-1:0] gw_core_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      gw_done_seen_reg <= '0;
    end else begin
      for (int n = 0; n < LINES; n++) begin
        for (int t = 0; t < TRACKERS; t++) begin
          if (grant_sent[t] && trk_line(t) == la_of(2'(n))) begin
            gw_core_reg[n] <= u_tracker.src_reg[t*`CVH_CORE_W];
          end
        end
        if (gw_phase_reg[n*2+:2] == GW_LB && !lb_det[gw_buf_reg[n*LB_W+:LB_W]]
            && !(det_prev_reg && det_buf_prev_reg == gw_buf_reg[n*LB_W+:LB_W])) begin
          gw_done_seen_reg[n] <= 1'b1;
        end
      end
    end
  end

  logic other_after_grant;
  always_comb begin
    other_after_grant = 1'b0;
    for (int t = 0; t < TRACKERS; t++) begin
      if (res_done && res_trk == TRK_W'(t) && gw_done_seen_reg[0] && trk_line(t) == la_of(2'd0)
          && u_tracker.src_reg[t*`CVH_CORE_W] != gw_core_reg[0]) begin
        other_after_grant = 1'b1;
      end
    end
  end

  `CVH_TRK_COVER(c_grant, |grant_sent)
  `CVH_TRK_COVER(c_grant_handoff, gw_phase_reg[1:0] == GW_LB)
  `CVH_TRK_COVER(c_grant_ack, gw_done_seen_reg[0])
  `CVH_TRK_COVER(c_other_after_ack, other_after_grant)
  logic upgrade_after_inval;
  assign upgrade_after_inval = msg_sent_valid && sent_inval_reg[msg_sent_trk]
                               && trk_msg_op[msg_sent_trk*MOP_W+:MOP_W] == `CVH_MRSP_COMP_UPG;

  `CVH_TRK_COVER(c_upgrade_after_inval, upgrade_after_inval)

endmodule

`undef CVH_TRK_ASSUME
`undef CVH_TRK_ASSERT
`undef CVH_TRK_COVER
