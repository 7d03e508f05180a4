// ============================================================================
// cvh_tracker_chk.sv
// Assertions for the transaction trackers
// ============================================================================
`include "cvh_defs.vh"

module cvh_tracker_chk #(
    parameter TRACKERS = 64,
    parameter SF_SETS  = 8192,
    parameter ACKS     = 16
) (
    input logic                                     clk,
    input logic                                     rst_n,
    input logic                                     alloc_valid,
    input logic [             $clog2(TRACKERS)-1:0] alloc_trk,
    input logic [                     TRACKERS-1:0] trk_free,
    input logic                                     rel_valid,
    input logic [             $clog2(TRACKERS)-1:0] rel_trk,
    input logic                                     new_valid,
    input logic [             $clog2(TRACKERS)-1:0] new_trk,
    input logic                                     rep_valid,
    input logic                                     rep_ready,
    input logic [             $clog2(TRACKERS)-1:0] rep_trk,
    input logic [                `CVH_REQ_OP_W-1:0] rep_opcode,
    input logic [                    `CVH_LA_W-1:0] rep_la,
    input logic [                  `CVH_CORE_W-1:0] rep_src,
    input logic                                     res_valid,
    input logic [             $clog2(TRACKERS)-1:0] res_trk,
    input logic [                     TRACKERS-1:0] trk_snp_req,
    input logic [                     TRACKERS-1:0] trk_rd_req,
    input logic [                     TRACKERS-1:0] trk_msg_req,
    input logic                                     snp_sent_valid,
    input logic [             $clog2(TRACKERS)-1:0] snp_sent_trk,
    input logic                                     rd_issue_valid,
    input logic [             $clog2(TRACKERS)-1:0] rd_issue_trk,
    input logic                                     rd_done_valid,
    input logic [             $clog2(TRACKERS)-1:0] rd_done_trk,
    input logic                                     msg_sent_valid,
    input logic [             $clog2(TRACKERS)-1:0] msg_sent_trk,
    input logic                                     timeout_valid,
    input logic [             $clog2(TRACKERS)-1:0] timeout_trk,
    input logic [                     TRACKERS-1:0] valid_reg,
    input logic [                     TRACKERS-1:0] chain_reg,
    input logic [                     TRACKERS-1:0] pend_reg,
    input logic [                     TRACKERS-1:0] wway_reg,
    input logic [                     TRACKERS-1:0] wfree_reg,
    input logic [                     TRACKERS-1:0] wvic_reg,
    input logic [                     TRACKERS-1:0] hold_reg,
    input logic [           TRACKERS*`CVH_LA_W-1:0] la_reg,
    input logic [     TRACKERS*$clog2(SF_SETS)-1:0] set_reg,
    input logic [                   TRACKERS*4-1:0] way_reg,
    input logic [                     TRACKERS-1:0] resolved_reg,
    input logic [                     TRACKERS-1:0] rd_busy_reg,
    input logic [                     TRACKERS-1:0] answering,
    input logic [          TRACKERS*`CVH_CORES-1:0] targets_reg,
    input logic [                     TRACKERS-1:0] trk_acking,
    input logic                                     ack_wr_valid,
    input logic                                     ack_room,
    input logic [             $clog2(TRACKERS)-1:0] ack_wr_trk,
    input logic [                     TRACKERS-1:0] retry_reg,
    input logic [                     TRACKERS-1:0] live,
    input logic [                     TRACKERS-1:0] leaving,
    input logic [                     TRACKERS-1:0] home_hold,
    input logic                                     retry_rel,
    input logic                                     rty_room,
    input logic [                     TRACKERS-1:0] wack_reg,
    input logic [                     TRACKERS-1:0] wlb_reg,
    input logic [                         ACKS-1:0] ack_valid_reg,
    input logic [               ACKS*`CVH_LA_W-1:0] ack_la_reg,

    // Answers, CompAcks and their refusals
    input logic [          TRACKERS*`CVH_SNP_OP_W-1:0] trk_snp_op,
    input logic [         TRACKERS*`CVH_MRSP_OP_W-1:0] trk_msg_op,
    input logic [                   `CVH_RSP_SLOTS-1:0] rsp_valid,
    input logic [                   `CVH_RSP_SLOTS-1:0] ack_flow,
    input logic [`CVH_RSP_SLOTS*$clog2(TRACKERS)-1:0] rsp_trk,
    input logic [     `CVH_RSP_SLOTS*`CVH_CORE_W-1:0] rsp_src,
    input logic [                   `CVH_RSP_SLOTS-1:0] rsp_refused,
    input logic [                   `CVH_RSP_SLOTS-1:0] ack_refused,
    input logic [                   `CVH_RSP_SLOTS-1:0] slot_refused,
    input logic                                         drsp_valid,
    input logic [               $clog2(TRACKERS)-1:0] drsp_trk,
    input logic [                    `CVH_CORE_W-1:0] drsp_src,
    input logic                                         drsp_refused,
    input logic                                         dfirst_valid,
    input logic [               $clog2(TRACKERS)-1:0] dfirst_trk,
    input logic [                    `CVH_CORE_W-1:0] dfirst_src,
    input logic                                         dfirst_taken,
    input logic                                         proto_valid,
    input logic [                                  1:0] proto_count,
    input logic [                                  3:0] proto_code,
    input logic [               $clog2(TRACKERS)-1:0] proto_trk
);

  localparam LA_W = `CVH_LA_W;
  localparam SET_W = $clog2(SF_SETS);
  localparam CORES = `CVH_CORES;

  // ==========================================================================
  // Line and way exclusion
  // ==========================================================================

  logic line_clash;
  logic way_clash;
  logic pend_grown;

  // Cores owing an answer, a cycle back
  logic [      TRACKERS-1:0] answering_prev_reg;
  logic [TRACKERS*CORES-1:0] targets_prev_reg;

  always_ff @(posedge clk) begin
    answering_prev_reg <= rst_n ? answering : '0;
    targets_prev_reg   <= targets_reg;
  end

  always_comb begin
    line_clash  = 1'b0;
    way_clash   = 1'b0;
    pend_grown  = 1'b0;
    for (int a = 0; a < TRACKERS; a++) begin
      if (answering[a] && answering_prev_reg[a]
          && (targets_reg[a*CORES+:CORES] & ~targets_prev_reg[a*CORES+:CORES]) != '0) begin
        pend_grown = 1'b1;
      end
      for (int b = a + 1; b < TRACKERS; b++) begin
        if (valid_reg[a] && valid_reg[b] && !chain_reg[a] && !chain_reg[b]
            && la_reg[a*LA_W+:LA_W] == la_reg[b*LA_W+:LA_W]) begin
          line_clash = 1'b1;
        end
        if (valid_reg[a] && valid_reg[b] && hold_reg[a] && hold_reg[b]
            && set_reg[a*SET_W+:SET_W] == set_reg[b*SET_W+:SET_W]
            && way_reg[a*4+:4] == way_reg[b*4+:4]) begin
          way_clash = 1'b1;
        end
      end
    end
  end

  a_one_head_per_line :
  assert property (@(posedge clk) disable iff (!rst_n) !line_clash)
  else $error("two entries of one line are past their hazard wait");

  a_one_wait_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ((chain_reg & wvic_reg) | (wvic_reg & wfree_reg) | (wfree_reg & wway_reg)
                    | (wvic_reg & wway_reg) | (pend_reg & (wvic_reg | wfree_reg))
                    | (wlb_reg & (chain_reg | pend_reg | wvic_reg | wfree_reg | wway_reg | wack_reg)))
                   == '0)
  else $error("an entry waits for two things at once");

  a_one_holder_per_way :
  assert property (@(posedge clk) disable iff (!rst_n) !way_clash)
  else $error("two live entries hold the same set and way");

  a_pending_shrinks :
  assert property (@(posedge clk) disable iff (!rst_n) !pend_grown)
  else $error("a core was added to the answers owed after the snoop went out");

  // ==========================================================================
  // Allocation and release
  // ==========================================================================

  logic [TRACKERS-1:0] allocated;
  logic [TRACKERS-1:0] timed_out;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      allocated <= '0;
      timed_out <= '0;
    end else begin
      if (rel_valid) allocated[rel_trk] <= 1'b0;
      if (alloc_valid) begin
        allocated[alloc_trk] <= 1'b1;
        timed_out[alloc_trk] <= 1'b0;
      end
      if (timeout_valid) timed_out[timeout_trk] <= 1'b1;
    end
  end

  a_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n)
                   alloc_valid |-> !allocated[alloc_trk] && trk_free[alloc_trk])
  else $error("entry allocated while live");

  a_release_once :
  assert property (@(posedge clk) disable iff (!rst_n) rel_valid |-> allocated[rel_trk])
  else $error("entry released without an allocation");

  a_free_matches :
  assert property (@(posedge clk) disable iff (!rst_n) trk_free == ~valid_reg)
  else $error("free vector disagrees with the valid bits");

  a_release_resolved :
  assert property (@(posedge clk) disable iff (!rst_n)
                   rel_valid |-> resolved_reg[rel_trk] || retry_reg[rel_trk])
  else $error("entry released before its lookup result");

  // The hold and the retry room reach the release a cycle late. The port
  // values must still block what they blocked when used directly.
  a_hold_blocks_release :
  assert property (@(posedge clk) disable iff (!rst_n) (live & leaving & home_hold) == '0)
  else $error("entry ready to leave while its home operation holds it");

  a_retry_room :
  assert property (@(posedge clk) disable iff (!rst_n) retry_rel |-> rty_room)
  else $error("retried entry released while the retry queue has no room");

  a_timeout_once :
  assert property (@(posedge clk) disable iff (!rst_n)
                   timeout_valid |-> valid_reg[timeout_trk] && !timed_out[timeout_trk])
  else $error("timeout reported twice for one allocation");

  // ==========================================================================
  // Lookup candidates
  // ==========================================================================

  a_new_is_head :
  assert property (@(posedge clk) disable iff (!rst_n)
                   new_valid |-> valid_reg[new_trk] && !chain_reg[new_trk])
  else $error("new candidate is waiting on its line");

  a_rep_held :
  assert property (@(posedge clk) disable iff (!rst_n)
                   rep_valid && !rep_ready |=> rep_valid
                   && $stable(
      {rep_trk, rep_opcode, rep_la, rep_src}
  ))
  else $error("replay candidate changed before it was taken");

  a_rep_is_head :
  assert property (@(posedge clk) disable iff (!rst_n)
                   rep_valid |-> valid_reg[rep_trk] && !chain_reg[rep_trk])
  else $error("replay candidate is waiting on its line");

  // Input assumption: a result names an entry that is being looked up
  a_res_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
                   res_valid |-> valid_reg[res_trk] && !chain_reg[res_trk] && !pend_reg[res_trk]
                   && !wway_reg[res_trk] && !wfree_reg[res_trk] && !wvic_reg[res_trk]
                   && !resolved_reg[res_trk])
  else $error("lookup result for an entry that is not being looked up");

  // ==========================================================================
  // Service pulses
  // ==========================================================================

  // Input assumptions: each unit serves only a flag that is raised
  a_snp_sent_req :
  assert property (@(posedge clk) disable iff (!rst_n) snp_sent_valid |-> trk_snp_req[snp_sent_trk])
  else $error("snoop sent for an entry with no snoop waiting");

  a_rd_issue_req :
  assert property (@(posedge clk) disable iff (!rst_n) rd_issue_valid |-> trk_rd_req[rd_issue_trk])
  else $error("read issued for an entry with no read waiting");

  a_rd_done_busy :
  assert property (@(posedge clk) disable iff (!rst_n) rd_done_valid |-> rd_busy_reg[rd_done_trk])
  else $error("read completed for an entry with no read in flight");

  // ==========================================================================
  // CompAck table
  // ==========================================================================

  a_ack_no_send :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (trk_acking & (trk_snp_req | trk_msg_req)) == '0)
  else $error("a tracker sends while its previous transaction waits for CompAck");

  a_ack_room :
  assert property (@(posedge clk) disable iff (!rst_n) ack_wr_valid |-> ack_room)
  else $error("CompAck table written while full");

  a_ack_one_per_tracker :
  assert property (@(posedge clk) disable iff (!rst_n) ack_wr_valid |-> !trk_acking[ack_wr_trk])
  else $error("second CompAck table entry for tracker %0d", ack_wr_trk);

  // An entry past its hazard waits must not share its line with a table
  // entry. The entry releasing into the table is left out by live.
  logic ack_line_clash;

  always_comb begin
    ack_line_clash = 1'b0;
    for (int t = 0; t < TRACKERS; t++) begin
      for (int k = 0; k < ACKS; k++) begin
        if (live[t] && !chain_reg[t] && !wack_reg[t] && !wlb_reg[t] && ack_valid_reg[k]
            && la_reg[t*LA_W+:LA_W] == ack_la_reg[k*LA_W+:LA_W]) begin
          ack_line_clash = 1'b1;
        end
      end
    end
  end

  a_ack_line_held :
  assert property (@(posedge clk) disable iff (!rst_n) !ack_line_clash)
  else $error("an entry goes on while its line waits for CompAck in the table");

  a_msg_sent_req :
  assert property (@(posedge clk) disable iff (!rst_n) msg_sent_valid |-> trk_msg_req[msg_sent_trk])
  else $error("message sent for an entry with no message waiting");

  // ==========================================================================
  // Snoop answers on s_rsp and s_dat
  // ==========================================================================

  localparam TRK_W = $clog2(TRACKERS);
  localparam CORE_W = `CVH_CORE_W;
  localparam SLOTS = `CVH_RSP_SLOTS;
  localparam SOP_W = `CVH_SNP_OP_W;
  localparam MOP_W = `CVH_MRSP_OP_W;

  // Verdict of the SnpRespData in flight, from its first beat to its drsp
  // pulse. The second beat may come after idle cycles, so the pulse follows
  // the verdict by two cycles or more.
  logic              held_taken_reg;
  logic              held_refused_reg;
  logic [ TRK_W-1:0] held_trk_reg;
  logic [CORE_W-1:0] held_src_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_taken_reg   <= 1'b0;
      held_refused_reg <= 1'b0;
    end else if (dfirst_valid) begin
      held_taken_reg   <= dfirst_taken;
      held_refused_reg <= !dfirst_taken;
    end else if (drsp_valid) begin
      held_taken_reg   <= 1'b0;
      held_refused_reg <= 1'b0;
    end
    if (dfirst_valid) begin
      held_trk_reg <= dfirst_trk;
      held_src_reg <= dfirst_src;
    end
  end

  logic rsp_beside_first;
  logic rsp_behind_first;

  always_comb begin
    rsp_beside_first = 1'b0;
    rsp_behind_first = 1'b0;
    for (int j = 0; j < SLOTS; j++) begin
      if (rsp_valid[j] && !rsp_refused[j] && dfirst_valid
          && rsp_trk[j*TRK_W+:TRK_W] == dfirst_trk && rsp_src[j*CORE_W+:CORE_W] == dfirst_src) begin
        rsp_beside_first = 1'b1;
      end
      if (rsp_valid[j] && !rsp_refused[j] && held_taken_reg
          && rsp_trk[j*TRK_W+:TRK_W] == held_trk_reg
          && rsp_src[j*CORE_W+:CORE_W] == held_src_reg) begin
        rsp_behind_first = 1'b1;
      end
    end
  end

  // A SnpRespData is taken at its first beat only from a core that owes the
  // tracker an answer, and the verdict stands at its drsp pulse, which the
  // snoop data buffer relies on
  a_first_owed :
  assert property (@(posedge clk) disable iff (!rst_n)
                   dfirst_valid && dfirst_taken |-> answering[dfirst_trk]
                   && targets_reg[dfirst_trk*CORES+int'(dfirst_src)])
  else $error("SnpRespData taken from core %0d, which owes tracker %0d no answer", dfirst_src, dfirst_trk);

  a_first_verdict_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
                   drsp_valid && (held_taken_reg || held_refused_reg) && drsp_trk == held_trk_reg
                   && drsp_src == held_src_reg |-> drsp_refused == held_refused_reg)
  else $error("SnpRespData to tracker %0d judged again at its last beat", drsp_trk);

  a_drsp_without_first :
  assert property (@(posedge clk) disable iff (!rst_n)
                   drsp_valid && held_refused_reg |-> drsp_refused)
  else $error("SnpRespData to tracker %0d taken after its first beat was refused", drsp_trk);

  // One answer per core: an s_rsp answer beside a taken first beat, or
  // behind it until its drsp pulse, is refused
  a_first_one_answer :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !(rsp_beside_first && dfirst_taken) && !rsp_behind_first)
  else $error("one core's SnpResp and SnpRespData both taken");

  // ==========================================================================
  // CompAck against the completion
  // ==========================================================================

  // Completions naming a tracker that ask for CompAck: CompUpgrade, and the
  // CompData a core may forward once a forwarding snoop has gone out
  logic [TRACKERS-1:0] comp_out_reg;
  logic                ack_early;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      comp_out_reg <= '0;
    end else begin
      if (msg_sent_valid && trk_msg_op[msg_sent_trk*MOP_W+:MOP_W] == `CVH_MRSP_COMP_UPG) begin
        comp_out_reg[msg_sent_trk] <= 1'b1;
      end
      if (snp_sent_valid && (trk_snp_op[snp_sent_trk*SOP_W+:SOP_W] == `CVH_SNP_SHARED_FWD
                             || trk_snp_op[snp_sent_trk*SOP_W+:SOP_W] == `CVH_SNP_UNIQUE_FWD)) begin
        comp_out_reg[snp_sent_trk] <= 1'b1;
      end
      if (alloc_valid) begin
        comp_out_reg[alloc_trk] <= 1'b0;
      end
    end
  end

  always_comb begin
    ack_early = 1'b0;
    for (int j = 0; j < SLOTS; j++) begin
      if (ack_flow[j] && !ack_refused[j] && !comp_out_reg[rsp_trk[j*TRK_W+:TRK_W]]) begin
        ack_early = 1'b1;
      end
    end
  end

  a_ack_after_completion :
  assert property (@(posedge clk) disable iff (!rst_n) !ack_early)
  else $error("CompAck taken by a tracker whose completion has not gone out");

  // ==========================================================================
  // Protocol error record
  // ==========================================================================

  // Tracker and code of the first refused slot, else of the data answer,
  // and the number of refused messages
  logic             rec_any;
  logic [      1:0] rec_count;
  logic [TRK_W-1:0] rec_trk;
  logic             rec_free;

  always_comb begin
    rec_any   = (slot_refused != '0) || (drsp_valid && drsp_refused);
    rec_count = 2'(drsp_valid && drsp_refused);
    for (int j = 0; j < SLOTS; j++) begin
      rec_count = rec_count + 2'(slot_refused[j]);
    end
    rec_trk  = drsp_trk;
    rec_free = !live[drsp_trk] && !trk_acking[drsp_trk];
    for (int j = SLOTS - 1; j >= 0; j--) begin
      if (slot_refused[j]) begin
        rec_trk  = rsp_trk[j*TRK_W+:TRK_W];
        rec_free = !live[rec_trk] && !trk_acking[rec_trk];
      end
    end
  end

  a_record_one_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
                   rec_any |=> proto_valid && proto_trk == $past(rec_trk)
                   && proto_code == ($past(rec_free) ? 4'd4 : 4'd5))
  else $error("tracker PROTO record mixes the fields of two answers");

  a_record_count :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ##1 proto_count == $past(rec_count) && proto_valid == (proto_count != '0))
  else $error("tracker PROTO record counts %0d refusals, expected %0d", proto_count, $past(rec_count));

endmodule

bind cvh_tracker cvh_tracker_chk #(
    .TRACKERS(TRACKERS),
    .SF_SETS (SF_SETS),
    .ACKS    (ACKS)
) u_cvh_tracker_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .alloc_valid    (alloc_valid),
    .alloc_trk      (alloc_trk),
    .trk_free       (trk_free),
    .rel_valid      (rel_valid),
    .rel_trk        (rel_trk),
    .new_valid      (new_valid),
    .new_trk        (new_trk),
    .rep_valid      (rep_valid),
    .rep_ready      (rep_ready),
    .rep_trk        (rep_trk),
    .rep_opcode     (rep_opcode),
    .rep_la         (rep_la),
    .rep_src        (rep_src),
    .res_valid      (res_valid),
    .res_trk        (res_trk),
    .trk_snp_req    (trk_snp_req),
    .trk_rd_req     (trk_rd_req),
    .trk_msg_req    (trk_msg_req),
    .snp_sent_valid (snp_sent_valid),
    .snp_sent_trk   (snp_sent_trk),
    .rd_issue_valid (rd_issue_valid),
    .rd_issue_trk   (rd_issue_trk),
    .rd_done_valid  (rd_done_valid),
    .rd_done_trk    (rd_done_trk),
    .msg_sent_valid (msg_sent_valid),
    .msg_sent_trk   (msg_sent_trk),
    .timeout_valid  (trk_timeout_valid),
    .timeout_trk    (trk_timeout_trk),
    .valid_reg      (u_entry.valid_reg),
    .chain_reg      (u_entry.chain_reg),
    .pend_reg       (u_entry.pend_reg),
    .wway_reg       (u_entry.wway_reg),
    .wfree_reg      (u_entry.wfree_reg),
    .wvic_reg       (u_entry.wvic_reg),
    .hold_reg       (u_entry.hold_reg),
    .la_reg         (la_reg),
    .set_reg        (u_entry.set_reg),
    .way_reg        (u_entry.way_reg),
    .resolved_reg   (u_flow.resolved_reg),
    .rd_busy_reg    (u_flow.rd_busy_reg),
    .answering      (u_flow.resolved_reg & ~u_flow.snp_req_reg),
    .targets_reg    (u_flow.targets_reg),
    .trk_acking     (trk_acking),
    .ack_wr_valid   (ack_wr_valid),
    .ack_room       (ack_room),
    .ack_wr_trk     (rel_idx),
    .retry_reg      (u_entry.retry_reg),
    .live           (live),
    .leaving        (done | handoff | ack_only),
    .home_hold      (trk_home_hold),
    .retry_rel      (rel_any && entry_retry[rel_idx]),
    .rty_room       (rty_room),
    .wack_reg       (u_entry.wack_reg),
    .wlb_reg        (u_entry.wlb_reg),
    .ack_valid_reg  (u_ack.valid_reg),
    .ack_la_reg     (u_ack.la_reg),
    .trk_snp_op     (trk_snp_op),
    .trk_msg_op     (trk_msg_op),
    .rsp_valid      (rsp_valid),
    .ack_flow       (ack_to_flow),
    .rsp_trk        (rsp_trk),
    .rsp_src        (rsp_src),
    .rsp_refused    (rsp_refused),
    .ack_refused    (ack_refused),
    .slot_refused   (slot_refused),
    .drsp_valid     (drsp_valid),
    .drsp_trk       (drsp_trk),
    .drsp_src       (drsp_src),
    .drsp_refused   (drsp_refused),
    .dfirst_valid   (dfirst_valid),
    .dfirst_trk     (dfirst_trk),
    .dfirst_src     (dfirst_src),
    .dfirst_taken   (dfirst_taken),
    .proto_valid    (proto_err_valid),
    .proto_count    (proto_count_reg),
    .proto_code     (proto_code_reg),
    .proto_trk      (proto_trk_reg)
);
