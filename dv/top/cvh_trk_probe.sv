// ============================================================================
// cvh_trk_probe.sv
// Tracker lifetime by phase, measurement only
// ============================================================================
`include "cvh_defs.vh"

module cvh_trk_probe #(
    parameter TRACKERS  = 64,
    parameter LINE_BUFS = 64
) (
    input logic                                 clk,
    input logic                                 rst_n,
    input logic [           `CVH_SLICE_W-1:0]   slice_id,
    input logic                                 s_req_valid,
    input logic                                 s_req_ready,
    input logic [            `CVH_CORE_W-1:0]   s_req_src,
    input logic [             `CVH_TXN_W-1:0]   s_req_txn,
    input logic                                 alloc_valid,
    input logic [             `CVH_TRK_W-1:0]   alloc_trk,
    input logic [          `CVH_REQ_OP_W-1:0]   alloc_opcode,
    input logic [            `CVH_CORE_W-1:0]   alloc_src,
    input logic [             `CVH_TXN_W-1:0]   alloc_txn,
    input logic                                 p4_valid,
    input logic [             `CVH_TRK_W-1:0]   p4_trk,
    input logic                                 p4_hit,
    input logic [           `CVH_STATE_W-1:0]   p4_state,
    input logic                                 res_valid,
    input logic [             `CVH_TRK_W-1:0]   res_trk,
    input logic                                 res_wait,
    input logic                                 snp_sent_valid,
    input logic [             `CVH_TRK_W-1:0]   snp_sent_trk,
    input logic [         `CVH_RSP_SLOTS-1:0]   rsp_valid,
    input logic [         `CVH_RSP_SLOTS-1:0]   ack_valid,
    input logic [`CVH_RSP_SLOTS*`CVH_TRK_W-1:0] rsp_trk,
    input logic                                 drsp_valid,
    input logic [             `CVH_TRK_W-1:0]   drsp_trk,
    input logic [              LINE_BUFS-1:0]   lb_valid,
    input logic [              LINE_BUFS-1:0]   lb_held,
    input logic                                 msg_sent_valid,
    input logic [             `CVH_TRK_W-1:0]   msg_sent_trk,
    input logic                                 fg_sent_valid,
    input logic [             `CVH_TRK_W-1:0]   fg_sent_trk,
    input logic                                 rel_valid,
    input logic [             `CVH_TRK_W-1:0]   rel_trk,
    input logic [               TRACKERS-1:0]   trk_valid,
    input logic                                 m_snp_valid,
    input logic                                 m_snp_ready,
    input logic                                 s_rsp_valid,
    input logic                                 s_rsp_ready,
    input logic [         `CVH_RSP_SLOTS-1:0]   s_rsp_slot_valid
);

  // ==========================================================================
  // Table layout
  // ==========================================================================

  // Phases, each ending at the event named
  localparam PH_QUEUE = 0;  // s_req accepted to allocation
  localparam PH_LOOKUP = 1;  // allocation to lookup result
  localparam PH_SNOOP = 2;  // result to last snoop sent
  localparam PH_RESP = 3;  // to last snoop response
  localparam PH_SEND = 4;  // to last completion sent; CompData leaves from the line buffer
  localparam PH_ACK = 5;  // to CompAck
  localparam PH_REL = 6;  // to release
  localparam PH_IDLE = 7;  // release to next allocation of the entry
  localparam PHASES = 8;

  localparam OPS = 6;  // RS, RU, MU, WB, Evict, other
  localparam STATES = 4;
  localparam ROWS = OPS * STATES;

  bit enabled;
  initial enabled = $test$plusargs("trk_probe");

  function automatic int op_row(input logic [`CVH_REQ_OP_W-1:0] opcode);
    case (opcode)
      `CVH_REQ_READ_SHARED: return 0;
      `CVH_REQ_READ_UNIQUE: return 1;
      `CVH_REQ_MAKE_UNIQUE: return 2;
      `CVH_REQ_WRITE_BACK:  return 3;
      `CVH_REQ_EVICT:       return 4;
      default:              return 5;
    endcase
  endfunction

  // ==========================================================================
  // Per-entry timestamps
  // ==========================================================================

  longint cycle;
  longint queue_cycles     [TRACKERS];
  longint t_alloc          [TRACKERS];
  longint t_result         [TRACKERS];
  longint t_snoop          [TRACKERS];
  longint t_resp           [TRACKERS];
  longint t_send           [TRACKERS];
  longint t_ack            [TRACKERS];
  longint t_release        [TRACKERS];
  int     entry_op         [TRACKERS];
  int     entry_state      [TRACKERS];
  bit     entry_live       [TRACKERS];
  bit     entry_resolved   [TRACKERS];
  bit     released_once    [TRACKERS];
  int     pass_state       [TRACKERS];

  // Accept cycles by requester and transaction
  longint accepted         [int];

  // Sums per row and phase
  longint sum              [ROWS][PHASES];
  longint rows_done        [ROWS];
  longint idle_sum;
  longint idle_count;
  longint live_sum;
  longint lb_valid_sum;
  longint lb_held_sum;
  longint samples;
  longint snoops;
  longint rsp_transfers;
  longint rsp_messages;

  function automatic longint later(input longint a, input longint b);
    return (a > b) ? a : b;
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycle <= 0;
      for (int t = 0; t < TRACKERS; t++) begin
        entry_live[t]    <= 1'b0;
        released_once[t] <= 1'b0;
      end
      accepted.delete();
    end else if (enabled) begin
      cycle   <= cycle + 1;
      samples <= samples + 1;
      live_sum <= live_sum + longint'($countones(trk_valid));
      lb_valid_sum <= lb_valid_sum + longint'($countones(lb_valid));
      lb_held_sum <= lb_held_sum + longint'($countones(lb_held));
      if (m_snp_valid && m_snp_ready) snoops <= snoops + 1;
      if (s_rsp_valid && s_rsp_ready) begin
        rsp_transfers <= rsp_transfers + 1;
        rsp_messages  <= rsp_messages + longint'($countones(s_rsp_slot_valid));
      end

      if (s_req_valid && s_req_ready) accepted[{s_req_src, s_req_txn}] = cycle;

      // State at lookup, taken in P4 and reported with the result a cycle later
      if (p4_valid) pass_state[p4_trk] <= p4_hit ? int'(p4_state) : int'(`CVH_SF_I);

      if (alloc_valid) begin
        automatic int t = alloc_trk;
        automatic int key = {alloc_src, alloc_txn};
        if (released_once[t]) begin
          idle_sum   += cycle - t_release[t];
          idle_count += 1;
        end
        queue_cycles[t]   <= accepted.exists(key) ? cycle - accepted[key] : 0;
        t_alloc[t]        <= cycle;
        t_result[t]       <= cycle;
        t_snoop[t]        <= cycle;
        t_resp[t]         <= cycle;
        t_send[t]         <= cycle;
        t_ack[t]          <= cycle;
        entry_op[t]       <= op_row(alloc_opcode);
        entry_state[t]    <= 0;
        entry_live[t]     <= 1'b1;
        entry_resolved[t] <= 1'b0;
      end

      if (res_valid && !res_wait && entry_live[res_trk]) begin
        t_result[res_trk]       <= cycle;
        entry_state[res_trk]    <= pass_state[res_trk];
        entry_resolved[res_trk] <= 1'b1;
      end

      if (snp_sent_valid) t_snoop[snp_sent_trk] <= cycle;
      for (int j = 0; j < `CVH_RSP_SLOTS; j++) begin
        automatic int t = rsp_trk[j*`CVH_TRK_W+:`CVH_TRK_W];
        if (rsp_valid[j]) t_resp[t] <= cycle;
        if (ack_valid[j]) t_ack[t] <= cycle;
      end
      if (drsp_valid) t_resp[drsp_trk] <= cycle;
      if (msg_sent_valid) t_send[msg_sent_trk] <= cycle;
      if (fg_sent_valid) t_send[fg_sent_trk] <= cycle;

      // Phases end in order, so an event that did not happen ends its
      // phase at the end of the one before
      if (rel_valid && entry_live[rel_trk]) begin
        automatic int     t = rel_trk;
        automatic int     row = entry_op[t] * STATES + entry_state[t];
        automatic longint e_result = t_result[t];
        automatic longint e_snoop = later(t_snoop[t], e_result);
        automatic longint e_resp = later(t_resp[t], e_snoop);
        automatic longint e_send = later(t_send[t], e_resp);
        automatic longint e_ack = later(t_ack[t], e_send);
        sum[row][PH_QUEUE]  += queue_cycles[t];
        sum[row][PH_LOOKUP] += e_result - t_alloc[t];
        sum[row][PH_SNOOP]  += e_snoop - e_result;
        sum[row][PH_RESP]   += e_resp - e_snoop;
        sum[row][PH_SEND]   += e_send - e_resp;
        sum[row][PH_ACK]    += e_ack - e_send;
        sum[row][PH_REL]    += cycle - e_ack;
        rows_done[row]      += 1;
        t_release[t]     <= cycle;
        released_once[t] <= 1'b1;
        entry_live[t]    <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Report
  // ==========================================================================

  final begin
    if (enabled) begin
      string  op_names   [OPS] = '{"ReadShared", "ReadUnique", "MakeUnique", "WriteBack", "Evict", "other"};
      string  st_names   [STATES] = '{"I", "S", "O", "U"};
      longint total_sum  [PHASES];
      longint total_count;
      longint life;
      total_count = 0;
      for (int p = 0; p < PHASES; p++) total_sum[p] = 0;
      $display("PROBE slice %0d tracker life in cycles, mean per phase (queue: s_req to allocation, not in life)",
               slice_id);
      $display("PROBE slice %0d %-10s %-2s %7s %6s %6s %6s %6s %6s %6s %6s %6s", slice_id, "opcode", "sf",
               "count", "queue", "lookup", "snoop", "resp", "send", "ack", "rel", "life");
      for (int r = 0; r < ROWS; r++) begin
        if (rows_done[r] == 0) continue;
        life = 0;
        for (int p = PH_LOOKUP; p <= PH_REL; p++) life += sum[r][p];
        $display("PROBE slice %0d %-10s %-2s %7d %6.1f %6.1f %6.1f %6.1f %6.1f %6.1f %6.1f %6.1f", slice_id,
                 op_names[r/STATES], st_names[r%STATES], rows_done[r],
                 real'(sum[r][PH_QUEUE]) / rows_done[r], real'(sum[r][PH_LOOKUP]) / rows_done[r],
                 real'(sum[r][PH_SNOOP]) / rows_done[r], real'(sum[r][PH_RESP]) / rows_done[r],
                 real'(sum[r][PH_SEND]) / rows_done[r], real'(sum[r][PH_ACK]) / rows_done[r],
                 real'(sum[r][PH_REL]) / rows_done[r], real'(life) / rows_done[r]);
        for (int p = 0; p < PHASES; p++) total_sum[p] += sum[r][p];
        total_count += rows_done[r];
      end
      if (total_count != 0) begin
        life = 0;
        for (int p = PH_LOOKUP; p <= PH_REL; p++) life += total_sum[p];
        $display("PROBE slice %0d %-10s %-2s %7d %6.1f %6.1f %6.1f %6.1f %6.1f %6.1f %6.1f %6.1f", slice_id, "all",
                 "", total_count, real'(total_sum[PH_QUEUE]) / total_count,
                 real'(total_sum[PH_LOOKUP]) / total_count, real'(total_sum[PH_SNOOP]) / total_count,
                 real'(total_sum[PH_RESP]) / total_count, real'(total_sum[PH_SEND]) / total_count,
                 real'(total_sum[PH_ACK]) / total_count, real'(total_sum[PH_REL]) / total_count,
                 real'(life) / total_count);
      end
      if (idle_count != 0 && samples != 0)
        $display("PROBE slice %0d release to next allocation %.1f cycles, trackers valid %.1f", slice_id,
                 real'(idle_sum) / idle_count, real'(live_sum) / samples);
      if (samples != 0)
        $display("PROBE slice %0d line buffers valid %.1f, of which finishing a released tracker's transaction %.1f",
                 slice_id, real'(lb_valid_sum) / samples, real'(lb_held_sum) / samples);
      if (samples != 0)
        $display("PROBE slice %0d m_snp busy %.2f, s_rsp transfers %.2f per cycle carrying %.2f messages", slice_id,
                 real'(snoops) / samples, real'(rsp_transfers) / samples, real'(rsp_messages) / samples);
    end
  end

endmodule

bind cvh_slice cvh_trk_probe #(
    .TRACKERS (TRACKERS),
    .LINE_BUFS(LINE_BUFS)
) u_cvh_trk_probe (
    .clk            (clk),
    .rst_n          (rst_n),
    .slice_id       (slice_id),
    .s_req_valid    (s_req_valid),
    .s_req_ready    (s_req_ready),
    .s_req_src      (s_req_src),
    .s_req_txn      (s_req_txn),
    .alloc_valid    (alloc_valid),
    .alloc_trk      (alloc_trk),
    .alloc_opcode   (alloc_opcode),
    .alloc_src      (alloc_src),
    .alloc_txn      (alloc_txn),
    .p4_valid       (u_sf.p4_valid_reg),
    .p4_trk         (u_sf.p4_trk_reg),
    .p4_hit         (u_sf.p4_hit_reg),
    .p4_state       (u_sf.p4_hit_state_reg),
    .res_valid      (res_valid),
    .res_trk        (res_trk),
    .res_wait       (res_wait_way || res_wait_free || res_wait_recall),
    .snp_sent_valid (snp_sent_valid),
    .snp_sent_trk   (snp_sent_trk),
    .rsp_valid      (rsp_valid),
    .ack_valid      (ack_valid),
    .rsp_trk        (rsp_trk),
    .drsp_valid     (drsp_valid),
    .drsp_trk       (drsp_trk),
    .lb_valid       (u_mem.u_rd.lb_valid_reg),
    .lb_held        (lb_held),
    .msg_sent_valid (msg_sent_valid),
    .msg_sent_trk   (msg_sent_trk),
    .fg_sent_valid  (fg_sent_valid),
    .fg_sent_trk    (fg_sent_trk),
    .rel_valid      (rel_valid),
    .rel_trk        (rel_trk),
    .trk_valid      (u_tracker.u_entry.valid_reg),
    .m_snp_valid    (m_snp_valid),
    .m_snp_ready    (m_snp_ready),
    .s_rsp_valid    (s_rsp_valid),
    .s_rsp_ready    (s_rsp_ready),
    .s_rsp_slot_valid(s_rsp_slot_valid)
);
