// ============================================================================
// cvh_tracker_env_chk.sv
// Tracker input rules asserted on the driving units
// ============================================================================
`include "cvh_defs.vh"

// The file holds one checker module per driving unit
/* verilator lint_off DECLFILENAME */

// ============================================================================
// Ingress
// ============================================================================

module cvh_tracker_env_ingress_chk #(
    parameter TRACKERS = 64
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        alloc_valid,
    input logic [$clog2(TRACKERS)-1:0] alloc_trk,
    input logic [        TRACKERS-1:0] trk_free
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  a_env_alloc_free :
  assert property (!alloc_valid || trk_free[alloc_trk])
  else $error("%m: allocation of tracker %0d, which is not free", alloc_trk);

endmodule

// ============================================================================
// Snoop filter results
// ============================================================================

module cvh_tracker_env_sf_chk #(
    parameter TRACKERS = 64,
    parameter VICTIMS  = 64,
    parameter SF_SETS  = 8192
) (
    input logic                                clk,
    input logic                                rst_n,
    input logic                                new_valid,
    input logic                                new_ready,
    input logic [        $clog2(TRACKERS)-1:0] new_trk,
    input logic                                rep_valid,
    input logic                                rep_ready,
    input logic [        $clog2(TRACKERS)-1:0] rep_trk,
    input logic                                res_valid,
    input logic [        $clog2(TRACKERS)-1:0] res_trk,
    input logic                                res_wait,
    input logic                                res_snp_valid,
    input logic [          `CVH_SNP_OP_W-1:0]  res_snp_op,
    input logic [             `CVH_CORES-1:0]  res_snp_targets,
    input logic                                res_fwd_valid,
    input logic [            `CVH_CORE_W-1:0]  res_fwd_core,
    input logic [                        1:0]  res_grant,
    input logic                                res_rd_now,
    input logic                                res_rd_nofwd,
    input logic [                        1:0]  res_reply,
    input logic                                res_need_ack,
    input logic [      TRACKERS*`CVH_LA_W-1:0] trk_la,
    input logic [    TRACKERS*`CVH_CORE_W-1:0] trk_src,
    input logic [  TRACKERS*`CVH_REQ_OP_W-1:0] trk_opcode,
    input logic [                 VICTIMS-1:0] vic_recalling,
    input logic [       VICTIMS*`CVH_LA_W-1:0] vic_la,
    input logic [                        2:0]  rcv_state,
    input logic [         $clog2(SF_SETS)-1:0] rcv_set
);

  localparam LA_W = `CVH_LA_W;
  localparam SET_W = $clog2(SF_SETS);
  localparam SET_LSB = 3;
  localparam [2:0] RCV_IDLE = 3'd0;
  localparam [2:0] RCV_DRAIN = 3'd1;

  // Lookups taken by P0 and not yet answered
  logic [TRACKERS-1:0] inflight_reg;
  logic [TRACKERS-1:0] take_mask;
  logic [TRACKERS-1:0] res_mask;

  always_comb begin
    take_mask = '0;
    res_mask  = '0;
    if (new_valid && new_ready) take_mask[new_trk] = 1'b1;
    if (rep_valid && rep_ready) take_mask[rep_trk] = 1'b1;
    if (res_valid) res_mask[res_trk] = 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) inflight_reg <= '0;
    else inflight_reg <= (inflight_reg | take_mask) & ~res_mask;
  end

  // Result that ends the lookup of a request from a core
  wire [           LA_W-1:0] res_la = trk_la[res_trk*LA_W+:LA_W];
  wire [    `CVH_CORE_W-1:0] res_src = trk_src[res_trk*`CVH_CORE_W+:`CVH_CORE_W];
  wire [  `CVH_REQ_OP_W-1:0] res_op = trk_opcode[res_trk*`CVH_REQ_OP_W+:`CVH_REQ_OP_W];
  wire                       res_done = res_valid && !res_wait;
  wire                       res_core = res_op <= `CVH_REQ_EVICT;
  wire                       rcv_owns = rcv_state != RCV_IDLE && rcv_state != RCV_DRAIN;
  wire                       res_snp_fwd = res_snp_op == `CVH_SNP_UNIQUE_FWD
                                           || res_snp_op == `CVH_SNP_SHARED_FWD;
  wire                       res_forwards = res_fwd_valid || (res_snp_valid && res_snp_fwd);

  logic res_recalling;
  always_comb begin
    res_recalling = 1'b0;
    for (int v = 0; v < VICTIMS; v++) begin
      if (vic_recalling[v] && vic_la[v*LA_W+:LA_W] == res_la) res_recalling = 1'b1;
    end
  end

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  a_env_res_taken :
  assert property (!res_valid || inflight_reg[res_trk])
  else $error("%m: result for tracker %0d, which has no lookup in the pipeline", res_trk);

  a_env_res_grant :
  assert property (!res_done || res_grant == 2'd0
                   || (!res_snp_valid && !res_fwd_valid && res_rd_now && res_reply == 2'd0
                       && res_need_ack))
  else $error("%m: Grant for tracker %0d with snoops or without a read of the line", res_trk);

  a_env_res_targets :
  assert property (!res_done || !res_core
                   || !((res_snp_valid && res_snp_targets[res_src])
                        || (res_fwd_valid && res_fwd_core == res_src)))
  else $error("%m: lookup of tracker %0d snoops its own requester %0d", res_trk, res_src);

  a_env_res_snoop_some :
  assert property (!res_done || !res_snp_valid || res_snp_targets != '0)
  else $error("%m: lookup of tracker %0d snoops no core", res_trk);

  a_env_res_fwd_read :
  assert property (!res_done || !res_rd_now || !res_forwards)
  else $error("%m: lookup of tracker %0d reads memory at once and forwards", res_trk);

  a_env_res_read_reply :
  assert property (!res_done || !res_core || !(res_rd_now || res_rd_nofwd) || res_reply == 2'd0)
  else $error("%m: lookup of tracker %0d reads memory for a reply other than CompData", res_trk);

  a_env_res_need_ack :
  assert property (!res_done || !(res_forwards || res_reply == 2'd1) || res_need_ack)
  else $error("%m: lookup of tracker %0d forwards or upgrades without asking for CompAck", res_trk);

  a_env_res_fwd_one :
  assert property (!res_done || !res_forwards
                   || (res_reply == 2'd0 && !(res_fwd_valid && res_snp_valid && res_snp_fwd)))
  else $error("%m: lookup of tracker %0d forwards twice or forwards with a reply of its own",
              res_trk);

  a_env_res_recall :
  assert property (!res_done || !res_recalling)
  else $error("%m: lookup of tracker %0d ends while its line %0h is recalled", res_trk, res_la);

  a_env_res_recover :
  assert property (!res_done || !rcv_owns || res_la[SET_LSB+:SET_W] != rcv_set)
  else $error("%m: lookup of tracker %0d ends in set %0d past its drain", res_trk, rcv_set);

endmodule

// ============================================================================
// Snoop unit
// ============================================================================

// Stray answers are the cores' faults, which the tracker and the snoop unit
// report as protocol errors. Each rule is checked one cycle late and is
// dropped once the slice has reported such an error, so the protocol error
// tests keep passing.
module cvh_tracker_env_snoop_chk #(
    parameter TRACKERS = 64
) (
    input logic                                       clk,
    input logic                                       rst_n,
    input logic [                       TRACKERS-1:0] trk_snp_req,
    input logic [         TRACKERS*`CVH_SNP_OP_W-1:0] trk_snp_op,
    input logic [            TRACKERS*`CVH_CORES-1:0] trk_snp_targets,
    input logic [           TRACKERS*`CVH_CORE_W-1:0] trk_src,
    input logic [        TRACKERS*`CVH_MRSP_OP_W-1:0] trk_msg_op,
    input logic                                       snp_sent_valid,
    input logic [               $clog2(TRACKERS)-1:0] snp_sent_trk,
    input logic                                       msg_sent_valid,
    input logic [               $clog2(TRACKERS)-1:0] msg_sent_trk,
    input logic [                 `CVH_RSP_SLOTS-1:0] rsp_valid,
    input logic [                 `CVH_RSP_SLOTS-1:0] rsp_fwded,
    input logic [                 `CVH_RSP_SLOTS-1:0] ack_valid,
    input logic [`CVH_RSP_SLOTS*$clog2(TRACKERS)-1:0] rsp_trk,
    input logic [     `CVH_RSP_SLOTS*`CVH_CORE_W-1:0] rsp_src,
    input logic                                       drsp_valid,
    input logic [               $clog2(TRACKERS)-1:0] drsp_trk,
    input logic [                    `CVH_CORE_W-1:0] drsp_src,
    input logic                                       proto_err
);

  localparam TRK_W = $clog2(TRACKERS);
  localparam CORES = `CVH_CORES;
  localparam CORE_W = `CVH_CORE_W;
  localparam SLOTS = `CVH_RSP_SLOTS;
  localparam SOP_W = `CVH_SNP_OP_W;
  localparam MOP_W = `CVH_MRSP_OP_W;

  // Cores that owe each tracker an answer, and the core that owes its CompAck
  logic [ TRACKERS*CORES-1:0] owed_reg;
  logic [       TRACKERS-1:0] ack_open_reg;
  logic [TRACKERS*CORE_W-1:0] ack_core_reg;
  logic [       TRACKERS-1:0] ack_hits;
  logic [       TRACKERS-1:0] ack_twice;
  logic [       TRACKERS-1:0] ack_stranger;
  logic [       TRACKERS-1:0] plain_answer;
  logic [ TRACKERS*CORES-1:0] answered;
  logic                       answers_over;

  always_comb begin
    answered     = '0;
    answers_over = 1'b0;
    ack_hits     = '0;
    ack_twice    = '0;
    ack_stranger = '0;
    for (int t = 0; t < TRACKERS; t++) begin
      for (int j = 0; j < SLOTS; j++) begin
        if (rsp_trk[j*TRK_W+:TRK_W] == TRK_W'(t)) begin
          if (rsp_valid[j]) begin
            if (!owed_reg[t*CORES+int'(rsp_src[j*CORE_W+:CORE_W])]
                || answered[t*CORES+int'(rsp_src[j*CORE_W+:CORE_W])]) begin
              answers_over = 1'b1;
            end
            answered[t*CORES+int'(rsp_src[j*CORE_W+:CORE_W])] = 1'b1;
          end
          if (ack_valid[j] && ack_hits[t]) ack_twice[t] = 1'b1;
          if (ack_valid[j] && rsp_src[j*CORE_W+:CORE_W] != ack_core_reg[t*CORE_W+:CORE_W]) begin
            ack_stranger[t] = 1'b1;
          end
          if (ack_valid[j]) ack_hits[t] = 1'b1;
        end
      end
      if (drsp_valid && drsp_trk == TRK_W'(t)) begin
        if (!owed_reg[t*CORES+int'(drsp_src)] || answered[t*CORES+int'(drsp_src)]) answers_over = 1'b1;
        answered[t*CORES+int'(drsp_src)] = 1'b1;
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

  function automatic logic forwards(input logic [SOP_W-1:0] op);
    return op == `CVH_SNP_UNIQUE_FWD || op == `CVH_SNP_SHARED_FWD;
  endfunction

  logic ack_unowed;

  always_comb begin
    ack_unowed = 1'b0;
    for (int t = 0; t < TRACKERS; t++) begin
      if (ack_twice[t] || ack_stranger[t]) ack_unowed = 1'b1;
      if (ack_hits[t] && !ack_open_reg[t]) ack_unowed = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owed_reg     <= '0;
      ack_open_reg <= '0;
    end else begin
      for (int t = 0; t < TRACKERS; t++) begin
        logic [CORES-1:0] owed;
        logic [SOP_W-1:0] snp_op;
        snp_op = trk_snp_op[t*SOP_W+:SOP_W];
        owed   = owed_reg[t*CORES+:CORES] & ~answered[t*CORES+:CORES];
        if (snp_sent_valid && snp_sent_trk == TRK_W'(t)) begin
          owed = owed | trk_snp_targets[t*CORES+:CORES];
        end
        owed_reg[t*CORES+:CORES] <= owed;
        if (ack_hits[t] && !ack_stranger[t]) begin
          ack_open_reg[t] <= 1'b0;
        end else if ((msg_sent_valid && msg_sent_trk == TRK_W'(t)
                      && trk_msg_op[t*MOP_W+:MOP_W] == `CVH_MRSP_COMP_UPG)
                     || (snp_sent_valid && snp_sent_trk == TRK_W'(t) && forwards(snp_op))) begin
          ack_open_reg[t]                  <= 1'b1;
          ack_core_reg[t*CORE_W+:CORE_W] <= trk_src[t*CORE_W+:CORE_W];
        end else if (plain_answer[t]) begin
          ack_open_reg[t] <= 1'b0;
        end
      end
    end
  end

  logic over_reg;
  logic unowed_reg;
  logic proto_seen_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      over_reg       <= 1'b0;
      unowed_reg     <= 1'b0;
      proto_seen_reg <= 1'b0;
    end else begin
      over_reg       <= answers_over;
      unowed_reg     <= ack_unowed;
      proto_seen_reg <= proto_seen_reg || proto_err;
    end
  end

  wire proto_any = proto_seen_reg || proto_err;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  a_env_snp_requested :
  assert property (!snp_sent_valid || trk_snp_req[snp_sent_trk])
  else $error("%m: snoop of tracker %0d sent without its request", snp_sent_trk);

  a_env_rsp_slot :
  assert property ((rsp_valid & ack_valid) == '0)
  else $error("%m: one s_rsp slot carries a response and a CompAck");

  a_env_rsp_owed :
  assert property (!over_reg || proto_any)
  else $error("%m: snoop answer from a core that owes the tracker none");

  a_env_ack_owed :
  assert property (!unowed_reg || proto_any)
  else $error("%m: CompAck for a tracker that owes none, or not from its requester");

endmodule

// ============================================================================
// Response channel
// ============================================================================

module cvh_tracker_env_egress_chk #(
    parameter TRACKERS = 64
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic [        TRACKERS-1:0] trk_msg_req,
    input logic [        TRACKERS-1:0] trk_acking,
    input logic                        alloc_valid,
    input logic [$clog2(TRACKERS)-1:0] alloc_trk,
    input logic                        res_valid,
    input logic [$clog2(TRACKERS)-1:0] res_trk,
    input logic                        res_wait,
    input logic [                 1:0] res_grant,
    input logic                        msg_sent_valid,
    input logic [$clog2(TRACKERS)-1:0] msg_sent_trk,
    input logic                        fg_sent_valid,
    input logic [$clog2(TRACKERS)-1:0] fg_sent_trk
);

  localparam [1:0] GRANT_NOW = 2'd1;

  // Fast Grants loaded by P4 and not yet accepted
  logic [TRACKERS-1:0] fast_open_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fast_open_reg <= '0;
    end else begin
      if (res_valid && !res_wait && res_grant == GRANT_NOW) fast_open_reg[res_trk] <= 1'b1;
      if (fg_sent_valid) fast_open_reg[fg_sent_trk] <= 1'b0;
      if (alloc_valid) fast_open_reg[alloc_trk] <= 1'b0;
    end
  end

  wire fast_result = res_valid && !res_wait && res_grant == GRANT_NOW && res_trk == fg_sent_trk;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  a_env_msg_requested :
  assert property (!msg_sent_valid || trk_msg_req[msg_sent_trk])
  else $error("%m: message of tracker %0d sent without its request", msg_sent_trk);

  a_env_fast_result :
  assert property (!fg_sent_valid || (!trk_acking[fg_sent_trk]
                                      && (fast_open_reg[fg_sent_trk] || fast_result)))
  else $error("%m: fast Grant of tracker %0d without a lookup result that loaded it", fg_sent_trk);

  a_env_rsp_one :
  assert property (!(msg_sent_valid && fg_sent_valid))
  else $error("%m: two tracker messages accepted in one cycle");

endmodule

// ============================================================================
// Memory port and line buffers
// ============================================================================

module cvh_tracker_env_mem_chk #(
    parameter TRACKERS  = 64,
    parameter LINE_BUFS = 64
) (
    input logic                                  clk,
    input logic                                  rst_n,
    input logic [                  TRACKERS-1:0] trk_rd_req,
    input logic [       TRACKERS*`CVH_LA_W-1:0]  trk_la,
    input logic                                  alloc_valid,
    input logic [          $clog2(TRACKERS)-1:0] alloc_trk,
    input logic                                  rd_issue_valid,
    input logic [          $clog2(TRACKERS)-1:0] rd_issue_trk,
    input logic                                  rd_done_valid,
    input logic [          $clog2(TRACKERS)-1:0] rd_done_trk,
    input logic                                  det_valid,
    input logic [          $clog2(TRACKERS)-1:0] det_trk,
    input logic [TRACKERS*$clog2(LINE_BUFS)-1:0] trk_buf,
    input logic [                 LINE_BUFS-1:0] lb_held,
    input logic [      LINE_BUFS*`CVH_LA_W-1:0]  lb_la
);

  localparam LA_W = `CVH_LA_W;
  localparam LB_W = $clog2(LINE_BUFS);

  // Reads issued for a tracker that has not handed off
  logic [TRACKERS-1:0] read_open_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_open_reg <= '0;
    end else begin
      if (rd_issue_valid) read_open_reg[rd_issue_trk] <= 1'b1;
      if (rd_done_valid) read_open_reg[rd_done_trk] <= 1'b0;
      if (det_valid) read_open_reg[det_trk] <= 1'b0;
      if (alloc_valid) read_open_reg[alloc_trk] <= 1'b0;
    end
  end

  // A buffer is detached exactly on the edge after its hand-off, with the
  // line of the tracker, and keeps that line while detached
  wire [LB_W-1:0] det_buf = trk_buf[det_trk*LB_W+:LB_W];

  logic                      det_prev_reg;
  logic [          LB_W-1:0] det_buf_prev_reg;
  logic [          LA_W-1:0] det_la_prev_reg;
  logic [     LINE_BUFS-1:0] held_prev_reg;
  logic [LINE_BUFS*LA_W-1:0] la_prev_reg;

  always_ff @(posedge clk) begin
    det_prev_reg     <= rst_n && det_valid;
    det_buf_prev_reg <= det_buf;
    det_la_prev_reg  <= trk_la[det_trk*LA_W+:LA_W];
    held_prev_reg    <= rst_n ? lb_held : '0;
    la_prev_reg      <= lb_la;
  end

  logic handoff_wrong;
  always_comb begin
    handoff_wrong = 1'b0;
    for (int b = 0; b < LINE_BUFS; b++) begin
      if (det_prev_reg && det_buf_prev_reg == LB_W'(b)) begin
        if (!lb_held[b] || lb_la[b*LA_W+:LA_W] != det_la_prev_reg) handoff_wrong = 1'b1;
      end else if (lb_held[b] && !(held_prev_reg[b]
                                   && lb_la[b*LA_W+:LA_W] == la_prev_reg[b*LA_W+:LA_W])) begin
        handoff_wrong = 1'b1;
      end
    end
  end

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  a_env_read_requested :
  assert property (!rd_issue_valid || trk_rd_req[rd_issue_trk])
  else $error("%m: read of tracker %0d issued without its request", rd_issue_trk);

  a_env_read_done :
  assert property (!rd_done_valid || read_open_reg[rd_done_trk])
  else $error("%m: read completion for tracker %0d, which has no read open", rd_done_trk);

  a_env_lb_handoff :
  assert property (!handoff_wrong)
  else $error("%m: a line buffer detached without its hand-off or changed its line");

  a_env_lb_free :
  assert property (!det_valid || !lb_held[det_buf])
  else $error("%m: hand-off of tracker %0d to detached buffer %0d", det_trk, det_buf);

endmodule

// ============================================================================
// Victim entries
// ============================================================================

module cvh_tracker_env_victim_chk #(
    parameter TRACKERS  = 64,
    parameter VICTIMS   = 64,
    parameter LINE_BUFS = 64,
    parameter ACKS      = 16
) (
    input logic                                  clk,
    input logic                                  rst_n,
    input logic [        TRACKERS*`CVH_MRSP_OP_W-1:0] trk_msg_op,
    input logic                                  alloc_valid,
    input logic [          $clog2(TRACKERS)-1:0] alloc_trk,
    input logic                                  msg_sent_valid,
    input logic [          $clog2(TRACKERS)-1:0] msg_sent_trk,
    input logic                                  wdata_done_valid,
    input logic [          $clog2(TRACKERS)-1:0] wdata_done_trk,
    input logic                                  res_valid,
    input logic [          $clog2(TRACKERS)-1:0] res_trk,
    input logic                                  res_wait,
    input logic [                  TRACKERS-1:0] trk_looked,
    input logic [       TRACKERS*`CVH_LA_W-1:0]  trk_la,
    input logic [                      ACKS-1:0] acking_valid,
    input logic [           ACKS*`CVH_LA_W-1:0]  acking_la,
    input logic [                 LINE_BUFS-1:0] lb_held,
    input logic [      LINE_BUFS*`CVH_LA_W-1:0]  lb_la,
    input logic [                   VICTIMS-1:0] vic_recalling,
    input logic [        VICTIMS*`CVH_LA_W-1:0]  vic_la
);

  localparam LA_W = `CVH_LA_W;
  localparam MOP_W = `CVH_MRSP_OP_W;

  // WriteData expected after a WriteDataGo
  logic [TRACKERS-1:0] wdata_open_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wdata_open_reg <= '0;
    end else begin
      if (msg_sent_valid && trk_msg_op[msg_sent_trk*MOP_W+:MOP_W] == `CVH_MRSP_WDATA_GO) begin
        wdata_open_reg[msg_sent_trk] <= 1'b1;
      end
      if (wdata_done_valid) wdata_open_reg[wdata_done_trk] <= 1'b0;
      if (alloc_valid) wdata_open_reg[alloc_trk] <= 1'b0;
    end
  end

  // A recall starts on a line that no looked-up tracker, CompAck entry or
  // detached line buffer holds, and that no lookup ended on in the cycle
  // before, and keeps its line
  logic               res_done_prev_reg;
  logic [   LA_W-1:0] res_la_prev_reg;
  logic [VICTIMS-1:0] rec_prev_reg;
  logic [VICTIMS*LA_W-1:0] la_prev_reg;

  always_ff @(posedge clk) begin
    res_done_prev_reg <= rst_n && res_valid && !res_wait;
    res_la_prev_reg   <= trk_la[res_trk*LA_W+:LA_W];
    rec_prev_reg      <= rst_n ? vic_recalling : '0;
    la_prev_reg       <= vic_la;
  end

  logic recall_wrong;
  always_comb begin
    recall_wrong = 1'b0;
    for (int v = 0; v < VICTIMS; v++) begin
      if (vic_recalling[v] && rec_prev_reg[v]
          && vic_la[v*LA_W+:LA_W] != la_prev_reg[v*LA_W+:LA_W]) begin
        recall_wrong = 1'b1;
      end
      if (vic_recalling[v] && !rec_prev_reg[v]) begin
        if (res_done_prev_reg && res_la_prev_reg == vic_la[v*LA_W+:LA_W]) recall_wrong = 1'b1;
        for (int t = 0; t < TRACKERS; t++) begin
          if (trk_looked[t] && trk_la[t*LA_W+:LA_W] == vic_la[v*LA_W+:LA_W]) recall_wrong = 1'b1;
        end
        for (int k = 0; k < ACKS; k++) begin
          if (acking_valid[k] && acking_la[k*LA_W+:LA_W] == vic_la[v*LA_W+:LA_W]) begin
            recall_wrong = 1'b1;
          end
        end
        for (int b = 0; b < LINE_BUFS; b++) begin
          if (lb_held[b] && lb_la[b*LA_W+:LA_W] == vic_la[v*LA_W+:LA_W]) recall_wrong = 1'b1;
        end
      end
    end
  end

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  a_env_wdata_done :
  assert property (!wdata_done_valid || wdata_open_reg[wdata_done_trk])
  else $error("%m: WriteData for tracker %0d without its WriteDataGo", wdata_done_trk);

  a_env_recall_start :
  assert property (!recall_wrong)
  else $error("%m: a recall started on a held line or changed its line");

endmodule

// ============================================================================
// Set recovery
// ============================================================================

module cvh_tracker_env_recover_chk #(
    parameter TRACKERS  = 64,
    parameter LINE_BUFS = 64,
    parameter ACKS      = 16,
    parameter SF_SETS   = 8192
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic [                      2:0] rcv_state,
    input logic [      $clog2(SF_SETS)-1:0] rcv_set,
    input logic                             res_valid,
    input logic [     $clog2(TRACKERS)-1:0] res_trk,
    input logic                             res_wait,
    input logic [             TRACKERS-1:0] trk_looked,
    input logic [  TRACKERS*`CVH_LA_W-1:0]  trk_la,
    input logic [                 ACKS-1:0] acking_valid,
    input logic [      ACKS*`CVH_LA_W-1:0]  acking_la,
    input logic [            LINE_BUFS-1:0] lb_held,
    input logic [ LINE_BUFS*`CVH_LA_W-1:0]  lb_la
);

  localparam LA_W = `CVH_LA_W;
  localparam SET_W = $clog2(SF_SETS);
  localparam SET_LSB = 3;
  localparam [2:0] RCV_IDLE = 3'd0;
  localparam [2:0] RCV_DRAIN = 3'd1;

  wire rcv_owns = rcv_state != RCV_IDLE && rcv_state != RCV_DRAIN;

  logic             owns_prev_reg;
  logic [SET_W-1:0] set_prev_reg;
  logic             res_done_prev_reg;
  logic [SET_W-1:0] res_set_prev_reg;

  always_ff @(posedge clk) begin
    owns_prev_reg     <= rst_n && rcv_owns;
    set_prev_reg      <= rcv_set;
    res_done_prev_reg <= rst_n && res_valid && !res_wait;
    res_set_prev_reg  <= trk_la[res_trk*LA_W+SET_LSB+:SET_W];
  end

  // The set is taken only when no looked-up tracker, CompAck entry or
  // detached line buffer holds a line of it, and no lookup ended there in
  // the cycle before
  logic set_held;
  always_comb begin
    set_held = res_done_prev_reg && res_set_prev_reg == rcv_set;
    for (int t = 0; t < TRACKERS; t++) begin
      if (trk_looked[t] && trk_la[t*LA_W+SET_LSB+:SET_W] == rcv_set) set_held = 1'b1;
    end
    for (int k = 0; k < ACKS; k++) begin
      if (acking_valid[k] && acking_la[k*LA_W+SET_LSB+:SET_W] == rcv_set) set_held = 1'b1;
    end
    for (int b = 0; b < LINE_BUFS; b++) begin
      if (lb_held[b] && lb_la[b*LA_W+SET_LSB+:SET_W] == rcv_set) set_held = 1'b1;
    end
  end

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  a_env_recover_set :
  assert property (!(rcv_owns && owns_prev_reg) || rcv_set == set_prev_reg)
  else $error("%m: set %0d changed past the drain of its recovery", rcv_set);

  a_env_recover_start :
  assert property (!(rcv_owns && !owns_prev_reg) || !set_held)
  else $error("%m: recovery took set %0d while a line of it was held", rcv_set);

endmodule

// ============================================================================
// Binds
// ============================================================================

bind cvh_slice cvh_tracker_env_ingress_chk #(
    .TRACKERS(TRACKERS)
) u_trk_env_ingress_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .alloc_valid(alloc_valid),
    .alloc_trk  (alloc_trk),
    .trk_free   (trk_free)
);

bind cvh_slice cvh_tracker_env_sf_chk #(
    .TRACKERS(TRACKERS),
    .VICTIMS (VICTIMS),
    .SF_SETS (SF_SETS)
) u_trk_env_sf_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .new_valid      (new_valid),
    .new_ready      (new_ready),
    .new_trk        (new_trk),
    .rep_valid      (rep_valid),
    .rep_ready      (rep_ready),
    .rep_trk        (rep_trk),
    .res_valid      (res_valid),
    .res_trk        (res_trk),
    .res_wait       (res_wait_way || res_wait_free || res_wait_recall || res_wait_park),
    .res_snp_valid  (res_snp_valid),
    .res_snp_op     (res_snp_op),
    .res_snp_targets(res_snp_targets),
    .res_fwd_valid  (res_fwd_valid),
    .res_fwd_core   (res_fwd_core),
    .res_grant      (res_grant),
    .res_rd_now     (res_rd_now),
    .res_rd_nofwd   (res_rd_nofwd),
    .res_reply      (res_reply),
    .res_need_ack   (res_need_ack),
    .trk_la         (trk_la),
    .trk_src        (trk_src),
    .trk_opcode     (u_tracker.opcode_reg),
    .vic_recalling  (vic_recalling),
    .vic_la         (vic_la),
    .rcv_state      (u_recover.state_reg),
    .rcv_set        (u_recover.active_set_reg)
);

bind cvh_slice cvh_tracker_env_snoop_chk #(
    .TRACKERS(TRACKERS)
) u_trk_env_snoop_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .trk_snp_req    (trk_snp_req),
    .trk_snp_op     (trk_snp_op),
    .trk_snp_targets(trk_snp_targets),
    .trk_src        (trk_src),
    .trk_msg_op     (trk_msg_op),
    .snp_sent_valid (snp_sent_valid),
    .snp_sent_trk   (snp_sent_trk),
    .msg_sent_valid (msg_sent_valid),
    .msg_sent_trk   (msg_sent_trk),
    .rsp_valid      (rsp_valid),
    .rsp_fwded      (rsp_fwded),
    .ack_valid      (ack_valid),
    .rsp_trk        (rsp_trk),
    .rsp_src        (rsp_src),
    .drsp_valid     (drsp_valid),
    .drsp_trk       (drsp_trk),
    .drsp_src       (drsp_src_reg),
    .proto_err      (err_tracker_proto_valid || err_snoop_proto_count != 2'd0)
);

bind cvh_slice cvh_tracker_env_egress_chk #(
    .TRACKERS(TRACKERS)
) u_trk_env_egress_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .trk_msg_req   (trk_msg_req),
    .trk_acking    (trk_acking),
    .alloc_valid   (alloc_valid),
    .alloc_trk     (alloc_trk),
    .res_valid     (res_valid),
    .res_trk       (res_trk),
    .res_wait      (res_wait_way || res_wait_free || res_wait_recall || res_wait_park),
    .res_grant     (res_grant),
    .msg_sent_valid(msg_sent_valid),
    .msg_sent_trk  (msg_sent_trk),
    .fg_sent_valid (fg_sent_valid),
    .fg_sent_trk   (fg_sent_trk)
);

bind cvh_slice cvh_tracker_env_mem_chk #(
    .TRACKERS (TRACKERS),
    .LINE_BUFS(LINE_BUFS)
) u_trk_env_mem_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .trk_rd_req    (trk_rd_req),
    .trk_la        (trk_la),
    .alloc_valid   (alloc_valid),
    .alloc_trk     (alloc_trk),
    .rd_issue_valid(rd_issue_valid),
    .rd_issue_trk  (rd_issue_trk),
    .rd_done_valid (rd_done_valid),
    .rd_done_trk   (rd_done_trk),
    .det_valid     (det_valid),
    .det_trk       (det_trk),
    .trk_buf       (trk_buf),
    .lb_held       (lb_held),
    .lb_la         (lb_la)
);

bind cvh_slice cvh_tracker_env_victim_chk #(
    .TRACKERS (TRACKERS),
    .VICTIMS  (VICTIMS),
    .LINE_BUFS(LINE_BUFS),
    .ACKS     (ACKS)
) u_trk_env_victim_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .trk_msg_op      (trk_msg_op),
    .alloc_valid     (alloc_valid),
    .alloc_trk       (alloc_trk),
    .msg_sent_valid  (msg_sent_valid),
    .msg_sent_trk    (msg_sent_trk),
    .wdata_done_valid(wdata_done_valid),
    .wdata_done_trk  (wdata_done_trk),
    .res_valid       (res_valid),
    .res_trk         (res_trk),
    .res_wait        (res_wait_way || res_wait_free || res_wait_recall || res_wait_park),
    .trk_looked      (trk_looked),
    .trk_la          (trk_la),
    .acking_valid    (acking_valid),
    .acking_la       (acking_la),
    .lb_held         (lb_held),
    .lb_la           (lb_la),
    .vic_recalling   (vic_recalling),
    .vic_la          (vic_la)
);

bind cvh_slice cvh_tracker_env_recover_chk #(
    .TRACKERS (TRACKERS),
    .LINE_BUFS(LINE_BUFS),
    .ACKS     (ACKS),
    .SF_SETS  (SF_SETS)
) u_trk_env_recover_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .rcv_state   (u_recover.state_reg),
    .rcv_set     (u_recover.active_set_reg),
    .res_valid   (res_valid),
    .res_trk     (res_trk),
    .res_wait    (res_wait_way || res_wait_free || res_wait_recall || res_wait_park),
    .trk_looked  (trk_looked),
    .trk_la      (trk_la),
    .acking_valid(acking_valid),
    .acking_la   (acking_la),
    .lb_held     (lb_held),
    .lb_la       (lb_la)
);
