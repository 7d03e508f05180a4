// ============================================================================
// cvh_sf_chk.sv
// Assertions for the snoop-filter pipeline
// ============================================================================
`include "cvh_defs.vh"
`include "cvh_regs.vh"

module cvh_sf_chk #(
    parameter SF_SETS      = 8192,
    parameter TRACKERS     = 64,
    parameter CODE_W       = 73,
    parameter QUEUE_SLOTS  = 3,
    parameter WRITE_BUDGET = 4
) (
    input logic clk,
    input logic rst_n,
    input logic init_done,
    input logic init_active,
    input logic [`CVH_SF_ROW_ADDR_W(SF_SETS/4)-1:0] init_row,
    input logic new_valid,
    input logic new_ready,
    input logic [$clog2(TRACKERS)-1:0] new_trk,
    input logic [`CVH_REQ_OP_W-1:0] new_opcode,
    input logic rep_valid,
    input logic rep_ready,
    input logic [$clog2(TRACKERS)-1:0] rep_trk,
    input logic [`CVH_REQ_OP_W-1:0] rep_opcode,
    input logic scrub_valid,
    input logic scrub_go,
    input logic rcv_go,
    input logic p1_valid_reg,
    input logic [$clog2(SF_SETS)-1:0] p1_set_reg,
    input logic p2_valid_reg,
    input logic [$clog2(SF_SETS)-1:0] p2_set_reg,
    input logic p3_valid_reg,
    input logic [$clog2(SF_SETS)-1:0] p3_set_reg,
    input logic p3_hit,
    input logic p3_alloc_ok,
    input logic p3_victim_ok,
    input logic [3:0] p3_way,
    input logic [11:0] p3_busy_reg,
    input logic [12*CODE_W-1:0] p3_row_reg,
    input logic recall_take,
    input logic p4_alloc_ok_reg,
    input logic p4_valid_reg,
    input logic p4_scrub_reg,
    input logic p4_rcv_reg,
    input logic p4_park_reg,
    input logic p4_corr_reg,
    input logic [$clog2(SF_SETS)-1:0] p4_set_reg,
    input logic [`CVH_REQ_OP_W-1:0] p4_op_reg,
    input logic [`CVH_CORE_W-1:0] p4_src_reg,
    input logic p4_hit_reg,
    input logic [`CVH_CORES-1:0] p4_hit_presence_reg,
    input logic p4_uncorr_reg,
    input logic p4_wait_way,
    input logic wq_push_any,
    input logic [4*$clog2(QUEUE_SLOTS+1)-1:0] queue_count,
    input logic [12*CODE_W-1:0] p4_write_row,
    input logic fg_valid,
    input logic fg_ready,
    input logic [$clog2(TRACKERS)-1:0] fg_trk,
    input logic res_valid,
    input logic [$clog2(TRACKERS)-1:0] res_trk,
    input logic res_wait_way,
    input logic res_wait_free,
    input logic res_wait_recall,
    input logic res_wait_park,
    input logic res_hold_way,
    input logic res_snp_valid,
    input logic [`CVH_SNP_OP_W-1:0] res_snp_op,
    input logic res_fwd_valid,
    input logic [1:0] res_grant,
    input logic res_rd_now,
    input logic res_rd_nofwd,
    input logic [1:0] res_reply,
    input logic res_need_ack,
    input logic [4*`CVH_ERR_REP_W-1:0] err_reports,
    input logic recover_valid,
    input logic [$clog2(SF_SETS)-1:0] recover_set,
    input logic [1:0] rcv_park_valid,
    input logic [2*$clog2(SF_SETS)-1:0] rcv_park_set,
    input logic rcv_drop
);

  localparam SET_W = $clog2(SF_SETS);
  localparam ROWS = SF_SETS / 4;
  localparam WAYS = 12;
  localparam CORES = `CVH_CORES;
  localparam STATE_W = `CVH_STATE_W;
  localparam TAG_W = `CVH_LA_W - 3 - SET_W;
  localparam CNT_W = $clog2(QUEUE_SLOTS + 1);

  // ==========================================================================
  // Row contents
  // ==========================================================================

  function automatic logic [STATE_W-1:0] entry_state(input logic [12*CODE_W-1:0] row,
                                                     input int way);
    return row[way*CODE_W+TAG_W+:STATE_W];
  endfunction

  function automatic logic [TAG_W-1:0] entry_tag(input logic [12*CODE_W-1:0] row, input int way);
    return row[way*CODE_W+:TAG_W];
  endfunction

  function automatic logic [CORES-1:0] entry_presence(input logic [12*CODE_W-1:0] row,
                                                      input int way);
    return row[way*CODE_W+TAG_W+STATE_W+:CORES];
  endfunction

  // Two valid entries with one tag
  function automatic logic row_tag_twice(input logic [12*CODE_W-1:0] row);
    row_tag_twice = 1'b0;
    for (int a = 0; a < WAYS; a++) begin
      for (int c = a + 1; c < WAYS; c++) begin
        if (entry_state(
                row, a
            ) != `CVH_SF_I && entry_state(
                row, c
            ) != `CVH_SF_I && entry_tag(
                row, a
            ) == entry_tag(
                row, c
            )) begin
          row_tag_twice = 1'b1;
        end
      end
    end
  endfunction

  // Two U entries with one tag
  function automatic logic row_u_twice(input logic [12*CODE_W-1:0] row);
    row_u_twice = 1'b0;
    for (int a = 0; a < WAYS; a++) begin
      for (int c = a + 1; c < WAYS; c++) begin
        if (entry_state(
                row, a
            ) == `CVH_SF_U && entry_state(
                row, c
            ) == `CVH_SF_U && entry_tag(
                row, a
            ) == entry_tag(
                row, c
            )) begin
          row_u_twice = 1'b1;
        end
      end
    end
  endfunction

  // A U entry whose presence is not exactly one core
  function automatic logic row_u_not_single(input logic [12*CODE_W-1:0] row);
    row_u_not_single = 1'b0;
    for (int a = 0; a < WAYS; a++) begin
      if (entry_state(row, a) == `CVH_SF_U && !$onehot(entry_presence(row, a))) begin
        row_u_not_single = 1'b1;
      end
    end
  endfunction

  // ==========================================================================
  // Candidates
  // ==========================================================================

  function automatic logic known_opcode(input logic [`CVH_REQ_OP_W-1:0] opcode);
    return opcode == `CVH_REQ_READ_SHARED || opcode == `CVH_REQ_READ_UNIQUE ||
        opcode == `CVH_REQ_MAKE_UNIQUE || opcode == `CVH_REQ_WRITE_BACK ||
        opcode == `CVH_REQ_EVICT || opcode == `CVH_REQ_ATOMIC || opcode == `CVH_REQ_IO_READ ||
        opcode == `CVH_REQ_IO_WRITE || opcode == `CVH_REQ_IO_WRITE_FULL;
  endfunction

  a_new_opcode :
  assert property (@(posedge clk) disable iff (!rst_n) new_valid |-> known_opcode(new_opcode));

  a_rep_opcode :
  assert property (@(posedge clk) disable iff (!rst_n) rep_valid |-> known_opcode(rep_opcode));

  a_new_ready_valid :
  assert property (@(posedge clk) disable iff (!rst_n) new_ready |-> new_valid && init_done);

  a_rep_ready_valid :
  assert property (@(posedge clk) disable iff (!rst_n) rep_ready |-> rep_valid && init_done);

  a_one_taken :
  assert property (@(posedge clk) disable iff (!rst_n) !(new_ready && rep_ready));

  // The result is registered four edges after the edge that takes the
  // candidate, so it is sampled on the fifth.
  a_latency_new :
  assert property (@(posedge clk) disable iff (!rst_n)
                   new_ready |-> ##5 res_valid && res_trk == $past(
      new_trk, 5
  ));

  a_latency_rep :
  assert property (@(posedge clk) disable iff (!rst_n)
                   rep_ready |-> ##5 res_valid && res_trk == $past(
      rep_trk, 5
  ));

  // ==========================================================================
  // Same-set interlock
  // ==========================================================================

  wire [3:0] stage_valid = {p4_valid_reg, p3_valid_reg, p2_valid_reg, p1_valid_reg};
  wire [SET_W-1:0] stage_set[0:3];
  assign stage_set[0] = p1_set_reg;
  assign stage_set[1] = p2_set_reg;
  assign stage_set[2] = p3_set_reg;
  assign stage_set[3] = p4_set_reg;

  logic set_twice;
  always_comb begin
    set_twice = 1'b0;
    for (int a = 0; a < 4; a++) begin
      for (int c = a + 1; c < 4; c++) begin
        if (stage_valid[a] && stage_valid[c] && stage_set[a] == stage_set[c]) begin
          set_twice = 1'b1;
        end
      end
    end
  end

  a_one_pass_per_set :
  assert property (@(posedge clk) disable iff (!rst_n) !set_twice);

  // ==========================================================================
  // Rows written, checked before an injected flip
  // ==========================================================================

  a_row_tag_once :
  assert property (@(posedge clk) disable iff (!rst_n) wq_push_any |-> !row_tag_twice(
      p4_write_row
  ));

  a_row_u_once :
  assert property (@(posedge clk) disable iff (!rst_n) wq_push_any |-> !row_u_twice(p4_write_row));

  a_row_u_single :
  assert property (@(posedge clk) disable iff (!rst_n) wq_push_any |-> !row_u_not_single(
      p4_write_row
  ));

  a_uncorr_no_write :
  assert property (@(posedge clk) disable iff (!rst_n)
                   p4_valid_reg && !p4_rcv_reg && (p4_uncorr_reg || p4_park_reg)
                   |-> !wq_push_any && !p4_wait_way);

  a_uncorr_parked :
  assert property (@(posedge clk) disable iff (!rst_n)
                   p4_valid_reg && !p4_rcv_reg && !p4_scrub_reg && (p4_uncorr_reg || p4_park_reg)
                   |=> res_valid && res_wait_park && !res_wait_way);

  a_park_only_blocked :
  assert property (@(posedge clk) disable iff (!rst_n)
                   res_valid && res_wait_park |-> !res_wait_way && !res_hold_way);

  // ==========================================================================
  // Recovery row write
  // ==========================================================================

  a_recovery_row_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
                   p4_valid_reg && p4_rcv_reg |-> wq_push_any && p4_write_row == '0);

  a_recovery_no_result :
  assert property (@(posedge clk) disable iff (!rst_n)
                   p4_valid_reg && p4_rcv_reg |-> !fg_valid && !recall_take ##1 !res_valid);

  a_recovery_alone :
  assert property (@(posedge clk) disable iff (!rst_n) rcv_go |-> !new_ready && !rep_ready && !scrub_go);

  // ==========================================================================
  // Grant
  // ==========================================================================

  wire [CORES-1:0] p4_src_bit = CORES'(1) << p4_src_reg;

  a_grant_found_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
                   fg_valid |-> p4_valid_reg && !p4_uncorr_reg && !p4_wait_way &&
                   (!p4_hit_reg || (p4_hit_presence_reg & ~p4_src_bit) == '0));

  a_grant_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n)
                   fg_valid |-> p4_op_reg == `CVH_REQ_READ_UNIQUE ||
                   (p4_op_reg == `CVH_REQ_MAKE_UNIQUE &&
                    !(p4_hit_reg && (p4_hit_presence_reg & p4_src_bit) != '0)));

  a_grant_reported :
  assert property (@(posedge clk) disable iff (!rst_n) fg_valid |=> res_valid && res_trk == $past(
      fg_trk
  ) && res_grant == ($past(
      fg_ready
  ) ? 2'd1 : 2'd2));

  a_grant_only_offered :
  assert property (@(posedge clk) disable iff (!rst_n) res_valid && res_grant != 2'd0 |-> $past(
      fg_valid
  ));

  a_wait_no_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   res_valid |-> !(res_wait_way && res_hold_way));

  // ==========================================================================
  // CompAck
  // ==========================================================================

  // A tracker left waiting only for CompAck moves into the CompAck table, so
  // a result that asks for CompAck without a completion that leads to one
  // leaves a table entry that no core answers.
  wire res_done = res_valid && !res_wait_way && !res_wait_free && !res_wait_recall
                  && !res_wait_park;
  wire res_forwards = res_fwd_valid
                      || (res_snp_valid && (res_snp_op == `CVH_SNP_SHARED_FWD
                                            || res_snp_op == `CVH_SNP_UNIQUE_FWD));
  wire res_ack_comp = res_reply == 2'd1 || (res_reply == 2'd0 && (res_rd_now || res_forwards));

  a_env_res_ack_comp :
  assert property (@(posedge clk) disable iff (!rst_n)
                   res_done && res_need_ack |-> res_ack_comp
                   && ($past(p4_op_reg) == `CVH_REQ_READ_SHARED
                       || $past(p4_op_reg) == `CVH_REQ_READ_UNIQUE
                       || $past(p4_op_reg) == `CVH_REQ_MAKE_UNIQUE))
  else $error("%m: result for tracker %0d asks for CompAck without CompUpgrade or CompData",
              res_trk);

  a_env_res_fwd_fallback :
  assert property (@(posedge clk) disable iff (!rst_n)
                   res_done && res_forwards |-> res_rd_nofwd)
  else $error("%m: result for tracker %0d forwards without its fallback read", res_trk);

  // ==========================================================================
  // Victim choice
  // ==========================================================================

  function automatic logic [STATE_W-1:0] p3_state(input int way);
    return p3_row_reg[way*CODE_W+TAG_W+:STATE_W];
  endfunction

  logic p3_choosing;
  logic p3_shared_spare;
  always_comb begin
    p3_choosing     = p3_valid_reg && !p3_hit && !p3_alloc_ok && p3_victim_ok;
    p3_shared_spare = 1'b0;
    for (int w = 0; w < WAYS; w++) begin
      if (p3_state(w) == `CVH_SF_S && !p3_busy_reg[w]) p3_shared_spare = 1'b1;
    end
  end

  a_victim_not_busy :
  assert property (@(posedge clk) disable iff (!rst_n) p3_choosing |-> !p3_busy_reg[p3_way])
  else $error("victim way %0d is held by a tracker", p3_way);

  a_victim_valid :
  assert property (@(posedge clk) disable iff (!rst_n) p3_choosing |-> p3_state(
      int'(p3_way)
  ) != `CVH_SF_I)
  else $error("victim way %0d is invalid", p3_way);

  a_victim_shared_first :
  assert property (@(posedge clk) disable iff (!rst_n) p3_choosing && p3_shared_spare |-> p3_state(
      int'(p3_way)
  ) == `CVH_SF_S)
  else $error("O or U victim chosen while an S way was free to take");

  a_recall_on_miss :
  assert property (@(posedge clk) disable iff (!rst_n)
                   recall_take |-> p4_valid_reg && !p4_hit_reg && !p4_alloc_ok_reg && !p4_uncorr_reg)
  else $error("recall from a pass that did not need a victim");

  // ==========================================================================
  // Write queues
  // ==========================================================================

  // Budget per bank. Slots and drains are checked by cvh_sf_store_chk.
  genvar g;
  generate
    for (g = 0; g < 4; g++) begin : g_queue
      wire [CNT_W-1:0] count = queue_count[g*CNT_W+:CNT_W];
      wire [2:0] in_flight = 3'(p1_valid_reg && p1_set_reg[1:0] == g) +
          3'(p2_valid_reg && p2_set_reg[1:0] == g) + 3'(p3_valid_reg && p3_set_reg[1:0] == g) +
          3'(p4_valid_reg && p4_set_reg[1:0] == g);

      a_count_bound :
      assert property (@(posedge clk) disable iff (!rst_n) count <= 2);

      a_slots_reserved :
      assert property (@(posedge clk) disable iff (!rst_n) 4'(count) + 4'(in_flight) <= WRITE_BUDGET);
    end
  endgenerate

  // ==========================================================================
  // Scrubber and error reports
  // ==========================================================================

  a_scrub_idle_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
                   scrub_go |-> scrub_valid && !new_valid && !rep_valid);

  a_scrub_no_result :
  assert property (@(posedge clk) disable iff (!rst_n)
                   p4_valid_reg && p4_scrub_reg |-> !fg_valid && !recall_take ##1 !res_valid);

  a_scrub_write_corrected :
  assert property (@(posedge clk) disable iff (!rst_n) wq_push_any && p4_scrub_reg |-> p4_corr_reg);

  // Slots in order: pass SF_CORR, pass SF_UNCORR, scrubber SF_CORR, scrubber SF_UNCORR
  for (g = 0; g < 4; g++) begin : g_report
    /* verilator lint_off UNUSEDSIGNAL */
    wire [`CVH_ERR_REP_W-1:0] rep = err_reports[g*`CVH_ERR_REP_W+:`CVH_ERR_REP_W];
    /* verilator lint_on UNUSEDSIGNAL */
    wire [`CVH_ERR_CLASS_W-1:0] rep_class = (g % 2 == 0) ? `CVH_ERR_CLASS_SF_CORR :
                                                          `CVH_ERR_CLASS_SF_UNCORR;
    wire [`CVH_ERR_UNIT_W-1:0] rep_unit = (g < 2) ? `CVH_ERR_UNIT_SF_PASS : `CVH_ERR_UNIT_SCRUBBER;

    a_report_fields :
    assert property (@(posedge clk) disable iff (!rst_n)
                     rep[`CVH_ERR_REP_VALID] |-> rep[`CVH_ERR_REP_CLASS] == rep_class &&
                     rep[`CVH_ERR_REP_UNIT] == rep_unit &&
                     rep[`CVH_ERR_REP_HTID_VALID] == (g < 2) &&
                     rep[`CVH_ERR_REP_COUNT] != 0 && rep[`CVH_ERR_REP_COUNT] <= 12 &&
                     rep[`CVH_ERR_REP_WAY] < 12);
  end

  // An uncorrectable entry is counted only by the read that marks its set.
  // A read of a marked set, or of a set the sequencer could not record,
  // raises the trigger but counts nothing, corrected entries of the row
  // included.
  wire report_set_marked = (rcv_park_valid[0] && rcv_park_set[0+:SET_W] == recover_set) ||
      (rcv_park_valid[1] && rcv_park_set[SET_W+:SET_W] == recover_set);
  wire uncorr_reported = err_reports[1*`CVH_ERR_REP_W+`CVH_ERR_REP_VALID] ||
      err_reports[3*`CVH_ERR_REP_W+`CVH_ERR_REP_VALID];
  wire corr_reported = err_reports[0*`CVH_ERR_REP_W+`CVH_ERR_REP_VALID] ||
      err_reports[2*`CVH_ERR_REP_W+`CVH_ERR_REP_VALID];

  a_uncorr_only_found :
  assert property (@(posedge clk) disable iff (!rst_n) uncorr_reported |-> recover_valid);

  a_uncorr_once :
  assert property (@(posedge clk) disable iff (!rst_n)
                   recover_valid |-> uncorr_reported == (!report_set_marked && !rcv_drop))
  else $error("SF_UNCORR report %0d for set %0d, marked %0d, dropped %0d", uncorr_reported,
              recover_set, report_set_marked, rcv_drop);

  a_corr_once :
  assert property (@(posedge clk) disable iff (!rst_n)
                   recover_valid && (report_set_marked || rcv_drop) |-> !corr_reported)
  else $error("SF_CORR report for set %0d, marked %0d, dropped %0d", recover_set,
              report_set_marked, rcv_drop);

  a_drop_found :
  assert property (@(posedge clk) disable iff (!rst_n) rcv_drop |-> recover_valid);

  // ==========================================================================
  // Initialization
  // ==========================================================================

  logic [ROWS-1:0] init_written;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      init_written <= '0;
    end else if (init_active) begin
      init_written[init_row] <= 1'b1;
    end
  end

  a_init_row_once :
  assert property (@(posedge clk) disable iff (!rst_n) init_active |-> !init_written[init_row]);

  a_init_all_rows :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(init_done) |-> &init_written);

  a_init_done_stays :
  assert property (@(posedge clk) disable iff (!rst_n) init_done |=> init_done);

  a_init_no_pass :
  assert property (@(posedge clk) disable iff (!rst_n) init_active |-> !p1_valid_reg);

endmodule

bind cvh_sf cvh_sf_chk #(
    .SF_SETS     (SF_SETS),
    .TRACKERS    (TRACKERS),
    .CODE_W      (CODE_W),
    .QUEUE_SLOTS (QUEUE_SLOTS),
    .WRITE_BUDGET(WRITE_BUDGET)
) u_cvh_sf_chk (.*);
