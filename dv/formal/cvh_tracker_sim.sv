// ============================================================================
// cvh_tracker_sim.sv
// Random simulation of the tracker proof wrapper
// ============================================================================
`include "cvh_defs.vh"
`include "cvh_regs.vh"

// The inputs are drawn at random within the wrapper's assumptions, and the
// simulation checks the assumptions as assertions. Each cycle is driven in
// three steps, because some assumptions relate an input to outputs that
// depend on other inputs of the same cycle.
module cvh_tracker_sim #(
    parameter CYCLES    = 200000,
    parameter EPOCH     = 2000,
    parameter SEED      = 11,
    parameter TRACKERS  = 2,
    parameter ACKS      = 1,
    parameter LINE_BUFS = 1
);

  localparam VICTIMS = 1;
  localparam SF_SETS = 2;
  localparam TRK_W = $clog2(TRACKERS);
  localparam LB_W = (LINE_BUFS > 1) ? $clog2(LINE_BUFS) : 1;
  localparam VIC_W = 1;
  localparam SET_W = 1;
  localparam SLOTS = `CVH_RSP_SLOTS;
  localparam MOP_W = `CVH_MRSP_OP_W;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   cycle = 0;
  int   seed_state = SEED;

  always #5 clk = ~clk;

  function automatic int unsigned draw(input int unsigned range);
    return $unsigned($random(seed_state)) % range;
  endfunction

  // ==========================================================================
  // Wrapper
  // ==========================================================================

  logic                       alloc_valid;
  logic [          TRK_W-1:0] alloc_trk;
  logic [               1:0]  alloc_line;
  logic                       alloc_core;
  logic                       alloc_resv;
  logic                       rty_room;
  logic                       new_ready;
  logic                       rep_ready;
  logic                       res_valid;
  logic [          TRK_W-1:0] res_trk;
  logic                       res_wait_way;
  logic                       res_wait_free;
  logic                       res_wait_recall;
  logic [          VIC_W-1:0] res_wait_vic;
  logic                       res_wait_park;
  logic                       res_hold_way;
  logic [          SET_W-1:0] res_set;
  logic [               3:0]  res_way;
  logic                       res_snp_valid;
  logic [`CVH_SNP_OP_W-1:0]   res_snp_op;
  logic [               1:0]  res_snp_cores;
  logic                       res_fwd_valid;
  logic                       res_fwd_core;
  logic [               1:0]  res_grant;
  logic                       res_rd_now;
  logic                       res_rd_nofwd;
  logic [               1:0]  res_reply;
  logic [`CVH_GSTATE_W-1:0]   res_gstate;
  logic                       res_need_ack;
  logic                       snp_sent_valid;
  logic [          TRK_W-1:0] snp_sent_trk;
  logic [          SLOTS-1:0] rsp_valid;
  logic [          SLOTS-1:0] rsp_fwded;
  logic [          SLOTS-1:0] ack_valid;
  logic [    SLOTS*TRK_W-1:0] rsp_trk;
  logic [          SLOTS-1:0] rsp_core;
  logic                       drsp_valid;
  logic [          TRK_W-1:0] drsp_trk;
  logic                       drsp_core;
  logic                       rd_issue_valid;
  logic [          TRK_W-1:0] rd_issue_trk;
  logic                       rd_done_valid;
  logic [          TRK_W-1:0] rd_done_trk;
  logic                       msg_sent_valid;
  logic [          TRK_W-1:0] msg_sent_trk;
  logic                       fg_sent_valid;
  logic [          TRK_W-1:0] fg_sent_trk;
  logic                       wdata_done_valid;
  logic [          TRK_W-1:0] wdata_done_trk;
  logic [        VICTIMS-1:0] vic_rec;
  logic [      VICTIMS*2-1:0] vic_line;
  logic                       rc_entry_ok;
  logic                       rcv_own;
  logic [          SET_W-1:0] rcv_set;
  logic                       rcv_wake;
  logic [ TRACKERS*LB_W-1:0]  trk_buf;
  logic [      LINE_BUFS-1:0] lb_det;
  logic [    LINE_BUFS*2-1:0] lb_line;

  /* verilator lint_off PINCONNECTEMPTY */
  cvh_tracker_prop #(
      .TRACKERS (TRACKERS),
      .ACKS     (ACKS),
      .LINE_BUFS(LINE_BUFS),
      .VICTIMS  (VICTIMS),
      .SF_SETS  (SF_SETS)
  ) u_prop (
      .clk             (clk),
      .rst_n           (rst_n),
      .alloc_valid     (alloc_valid),
      .alloc_trk       (alloc_trk),
      .alloc_class     (2'd0),
      .alloc_opcode    (4'd0),
      .alloc_line      (alloc_line),
      .alloc_core      (alloc_core),
      .alloc_txn       (8'd0),
      .alloc_resv      (alloc_resv),
      .rty_room        (rty_room),
      .new_ready       (new_ready),
      .rep_ready       (rep_ready),
      .bw_set          ('0),
      .bw_trk          ('0),
      .res_valid       (res_valid),
      .res_trk         (res_trk),
      .res_wait_way    (res_wait_way),
      .res_wait_free   (res_wait_free),
      .res_wait_recall (res_wait_recall),
      .res_wait_vic    (res_wait_vic),
      .res_wait_park   (res_wait_park),
      .res_hold_way    (res_hold_way),
      .res_set         (res_set),
      .res_way         (res_way),
      .res_snp_valid   (res_snp_valid),
      .res_snp_op      (res_snp_op),
      .res_snp_cores   (res_snp_cores),
      .res_fwd_valid   (res_fwd_valid),
      .res_fwd_core    (res_fwd_core),
      .res_grant       (res_grant),
      .res_rd_now      (res_rd_now),
      .res_rd_nofwd    (res_rd_nofwd),
      .res_reply       (res_reply),
      .res_gstate      (res_gstate),
      .res_dirty       (1'b0),
      .res_need_ack    (res_need_ack),
      .snp_sent_valid  (snp_sent_valid),
      .snp_sent_trk    (snp_sent_trk),
      .rsp_valid       (rsp_valid),
      .rsp_fwded       (rsp_fwded),
      .ack_valid       (ack_valid),
      .rsp_trk         (rsp_trk),
      .rsp_core        (rsp_core),
      .drsp_valid      (drsp_valid),
      .drsp_trk        (drsp_trk),
      .drsp_core       (drsp_core),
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
      .timeout_en      (1'b0),
      .timeout_limit   ('0),
      .vic_rec         (vic_rec),
      .vic_line        (vic_line),
      .rc_entry_ok     (rc_entry_ok),
      .rcv_own         (rcv_own),
      .rcv_set         (rcv_set),
      .rcv_wake        (rcv_wake),
      .trk_buf         (trk_buf),
      .lb_det          (lb_det),
      .lb_line         (lb_line),
      .lb_wait_flags   ('0),
      .lb_bw_ways      (12'd0),
      .lb_set_held     (1'b0),
      .lb_free_hold    (1'b0),
      .lb_free_set     ('0)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ==========================================================================
  // Stimulus
  // ==========================================================================

  initial begin
    alloc_valid      = 1'b0;
    res_valid        = 1'b0;
    snp_sent_valid   = 1'b0;
    rsp_valid        = '0;
    ack_valid        = '0;
    drsp_valid       = 1'b0;
    rd_issue_valid   = 1'b0;
    rd_done_valid    = 1'b0;
    msg_sent_valid   = 1'b0;
    fg_sent_valid    = 1'b0;
    wdata_done_valid = 1'b0;
    vic_rec          = '0;
    vic_line         = '0;
    rcv_own          = 1'b0;
    rcv_set          = '0;
    lb_det           = '0;
    lb_line          = '0;
    trk_buf          = '0;
    rty_room         = 1'b1;
  end

  // Answers drawn for one tracker in the current cycle
  function automatic logic [1:0] owed_of(input int t);
    return u_prop.owed_reg[t*2+:2];
  endfunction

  always @(negedge clk) begin
    int          pick;
    logic [1:0]  owed_left[TRACKERS];
    logic [TRACKERS-1:0] acked;
    logic [LINE_BUFS-1:0] buf_free;

    cycle = cycle + 1;
    rst_n = (cycle % EPOCH) >= 3;

    // Step 1: records of the other holders and the inputs that det_valid
    // and the lookup rules depend on
    rty_room     = draw(4) != 0;
    rc_entry_ok  = draw(4) == 0;
    rcv_wake     = draw(8) == 0;
    alloc_resv   = draw(8) == 0;
    res_hold_way = draw(2) == 0;
    res_set      = SET_W'(draw(SF_SETS));
    res_way      = 4'(draw(12));

    for (int b = 0; b < LINE_BUFS; b++) begin
      if (u_prop.det_prev_reg && u_prop.det_buf_prev_reg == LB_W'(b)) begin
        lb_det[b]        = 1'b1;
        lb_line[b*2+:2]  = u_prop.det_line_prev_reg;
      end else if (lb_det[b] && draw(12) == 0) begin
        lb_det[b] = 1'b0;
      end
    end

    if (!rst_n) begin
      lb_det  = '0;
      vic_rec = '0;
      rcv_own = 1'b0;
    end
    #1;

    // Recalls and recovery start only on lines and sets nobody holds
    for (int v = 0; v < VICTIMS; v++) begin
      if (vic_rec[v]) begin
        if (draw(16) == 0) vic_rec[v] = 1'b0;
      end else if (rst_n && draw(64) == 0) begin
        vic_line[v*2+:2] = 2'(draw(4));
        vic_rec[v] = !u_prop.line_held[vic_line[v*2+:2]]
                     && !u_prop.line_done_prev_reg[vic_line[v*2+:2]];
        for (int w = 0; w < VICTIMS; w++) begin
          if (w != v && vic_rec[w] && vic_line[w*2+:2] == vic_line[v*2+:2]) vic_rec[v] = 1'b0;
        end
      end
    end
    if (rcv_own) begin
      if (draw(32) == 0) rcv_own = 1'b0;
    end else if (rst_n && draw(128) == 0) begin
      rcv_set = SET_W'(draw(SF_SETS));
      rcv_own = !u_prop.set_held[rcv_set] && !u_prop.set_done_prev_reg[rcv_set];
    end

    // A read takes the lowest buffer that is neither detached nor held by
    // the read of another tracker
    buf_free = ~lb_det;
    for (int t = 0; t < TRACKERS; t++) begin
      if (u_prop.u_tracker.u_flow.lb_reg[t]) buf_free[trk_buf[t*LB_W+:LB_W]] = 1'b0;
    end
    #1;

    // Step 2: allocation and lookups
    alloc_trk   = TRK_W'(draw(TRACKERS));
    alloc_valid = rst_n && draw(3) == 0 && u_prop.trk_free[alloc_trk];
    alloc_line  = 2'(draw(4));
    alloc_core  = 1'(draw(2));
    new_ready   = draw(4) != 0;
    rep_ready   = draw(3) != 0;

    res_trk   = TRK_W'(draw(TRACKERS));
    res_valid = rst_n && u_prop.inflight_reg[res_trk] && draw(2) == 0;
    pick      = draw(16);
    res_wait_way    = pick == 0;
    res_wait_free   = pick == 1;
    res_wait_recall = pick == 2;
    res_wait_park   = pick == 3;
    res_wait_vic    = VIC_W'(draw(VICTIMS));
    #1;
    if (res_valid && u_prop.res_done && (u_prop.res_recalling || u_prop.res_parked)) begin
      res_wait_recall = 1'b1;
    end

    // Result fields: a third of the results grant, the rest snoop or not
    pick          = draw(12);
    res_grant     = pick < 3 ? 2'(1 + draw(2)) : 2'd0;
    res_snp_valid = pick >= 3 && pick < 7;
    res_fwd_valid = pick >= 5 && pick < 9;
    res_snp_op    = res_fwd_valid ? 3'(2 + draw(2)) : 3'(draw(4));
    res_fwd_core  = !u_prop.u_tracker.src_reg[res_trk*`CVH_CORE_W];
    res_snp_cores = 2'b01 << res_fwd_core;
    res_rd_now    = res_grant != 2'd0
                    || (draw(2) == 0 && !res_fwd_valid && !(res_snp_valid && res_snp_op <= 3'd1));
    res_reply     = (res_grant != 2'd0 || res_fwd_valid || (res_snp_valid && res_snp_op <= 3'd1))
                    ? 2'd0 : 2'(draw(4));
    res_rd_nofwd  = res_reply == 2'd0
                    && (draw(2) == 0 || res_fwd_valid || (res_snp_valid && res_snp_op <= 3'd1));
    res_rd_now    = res_rd_now && res_reply == 2'd0;
    res_gstate    = 2'(draw(4));
    res_need_ack  = res_grant != 2'd0 || res_reply == 2'd1 || res_fwd_valid
                    || (res_snp_valid && res_snp_op <= 3'd1)
                    || (res_reply == 2'd0 && res_rd_now && draw(2) == 0);
    #1;

    // Step 3: service pulses
    snp_sent_trk   = TRK_W'(draw(TRACKERS));
    snp_sent_valid = rst_n && u_prop.trk_snp_req[snp_sent_trk] && draw(2) == 0;

    for (int t = 0; t < TRACKERS; t++) owed_left[t] = owed_of(t);
    acked = '0;
    for (int j = 0; j < SLOTS; j++) begin
      int t;
      t = int'(draw(TRACKERS));
      rsp_trk[j*TRK_W+:TRK_W] = TRK_W'(t);
      rsp_valid[j] = 1'b0;
      ack_valid[j] = 1'b0;
      rsp_fwded[j] = draw(2) == 0;
      rsp_core[j]  = owed_left[t][1] && (!owed_left[t][0] || draw(2) == 0);
      if (rst_n && owed_left[t] != 2'd0 && draw(3) == 0) begin
        rsp_valid[j] = 1'b1;
        owed_left[t][rsp_core[j]] = 1'b0;
      end else if (rst_n && u_prop.ack_open_reg[t] && !acked[t] && draw(6) == 0) begin
        ack_valid[j] = 1'b1;
        acked[t]     = 1'b1;
        rsp_core[j]  = u_prop.ack_core_reg[t];
      end
    end
    drsp_trk   = TRK_W'(draw(TRACKERS));
    drsp_core  = owed_left[drsp_trk][1] && (!owed_left[drsp_trk][0] || draw(2) == 0);
    drsp_valid = rst_n && owed_left[drsp_trk] != 2'd0 && draw(8) == 0;

    rd_issue_trk   = TRK_W'(draw(TRACKERS));
    rd_issue_valid = rst_n && u_prop.trk_rd_req[rd_issue_trk] && buf_free != '0 && draw(2) == 0;
    for (int b = LINE_BUFS - 1; b >= 0; b--) begin
      if (rd_issue_valid && buf_free[b]) trk_buf[rd_issue_trk*LB_W+:LB_W] = LB_W'(b);
    end
    rd_done_trk    = TRK_W'(draw(TRACKERS));
    rd_done_valid  = rst_n && u_prop.read_open_reg[rd_done_trk] && draw(6) == 0;
    wdata_done_trk   = TRK_W'(draw(TRACKERS));
    wdata_done_valid = rst_n && u_prop.wdata_open_reg[wdata_done_trk] && draw(3) == 0;

    fg_sent_trk   = TRK_W'(draw(TRACKERS));
    fg_sent_valid = rst_n && !u_prop.u_tracker.trk_acking[fg_sent_trk]
                    && (u_prop.fast_open_reg[fg_sent_trk]
                        || (u_prop.res_done && res_trk == fg_sent_trk && res_grant == 2'd1))
                    && draw(2) == 0;
    msg_sent_trk   = TRK_W'(draw(TRACKERS));
    msg_sent_valid = rst_n && !fg_sent_valid && u_prop.trk_msg_req[msg_sent_trk] && draw(2) == 0;
  end

  // ==========================================================================
  // Reachability
  // ==========================================================================

  int grants = 0;
  int handoffs = 0;
  int closed = 0;
  int upgrades = 0;
  int acks_two = 0;
  int bufs_two = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (|u_prop.grant_sent) grants++;
      for (int n = 0; n < 4; n++) begin
        if (u_prop.gw_phase_reg[n*2+:2] == 2'd1 && u_prop.det_valid
            && u_prop.det_trk == u_prop.gw_trk_reg[n*TRK_W+:TRK_W]) begin
          handoffs++;
        end
        if (u_prop.gw_phase_reg[n*2+:2] == 2'd2
            && !lb_det[u_prop.gw_buf_reg[n*LB_W+:LB_W]]) begin
          closed++;
        end
      end
      if (msg_sent_valid && u_prop.trk_msg_op[msg_sent_trk*MOP_W+:MOP_W] == `CVH_MRSP_COMP_UPG
          && u_prop.sent_inval_reg[msg_sent_trk]) begin
        upgrades++;
      end
      if ($countones(u_prop.acking_valid) >= 2) acks_two++;
      if ($countones(lb_det) >= 2) bufs_two++;
    end
    if (cycle == CYCLES) begin
      $display("grants %0d, hand-offs %0d, Grant windows closed %0d, CompUpgrades after invalidation %0d",
               grants, handoffs, closed, upgrades);
      $display("cycles with two CompAck entries %0d, with two detached buffers %0d", acks_two,
               bufs_two);
      if (grants == 0 || handoffs == 0 || closed == 0 || upgrades == 0) begin
        $display("FAIL: a Grant sequence or an invalidated CompUpgrade was not reached in %0d cycles",
                 CYCLES);
        $fatal(1);
      end
      if ((ACKS > 1 && acks_two == 0) || (LINE_BUFS > 1 && bufs_two == 0)) begin
        $display("FAIL: two CompAck entries or two detached buffers were not reached in %0d cycles",
                 CYCLES);
        $fatal(1);
      end
      $display("PASS: %0d cycles, no assertion failed", CYCLES);
      $finish;
    end
  end

endmodule
