// ============================================================================
// cvh_victim_chk.sv
// Victim entry allocation and ordering checks
// ============================================================================
`include "cvh_defs.vh"

module cvh_victim_chk #(
    parameter VICTIMS = 64
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         vic_free_valid,
    input logic [  $clog2(VICTIMS)-1:0] vic_free_idx,
    input logic                         free_valid_reg,
    input logic [$clog2(VICTIMS+1)-1:0] free_count_reg,
    input logic                         rc_offer_valid_reg,
    input logic [  $clog2(VICTIMS)-1:0] rc_offer_idx_reg,
    input logic                         rc_pend_valid_reg,
    input logic [  $clog2(VICTIMS)-1:0] rc_pend_idx_reg,
    input logic                         recall_take,
    input logic                         res_recall_valid,
    input logic [        `CVH_LA_W-1:0] res_recall_la,
    input logic [     `CVH_STATE_W-1:0] res_recall_state,
    input logic [          VICTIMS-1:0] recalling,
    input logic [          VICTIMS-1:0] rc_dat_pending,
    input logic [          VICTIMS-1:0] kind_recall_reg,
    input logic [          VICTIMS-1:0] rc_free_mask,
    input logic [          VICTIMS-1:0] pred_valid_reg,
    input logic [  $clog2(VICTIMS)-1:0] pred_idx_reg      [VICTIMS],
    input logic                         vic_alloc_valid,
    input logic [        `CVH_LA_W-1:0] vic_alloc_la,
    input logic                         s_dat_valid,
    input logic                         s_dat_ready,
    input logic                         s_dat_beat,
    input logic                         s_dat_crd,
    input logic                         vd_wr_valid,
    input logic [  $clog2(VICTIMS)-1:0] vd_wr_entry,
    input logic                         vd_wr_beat,
    input logic                         in_valid_reg,
    input logic                         in_beat_reg,
    input logic [   `CVH_SDAT_OP_W-1:0] in_opcode_reg,
    input logic [      `CVH_HTID_W-1:0] in_htid_reg,
    input logic                         in_dirty_reg,
    input logic                         proto_err_valid,
    input logic [                  3:0] proto_err_code,
    input logic [      `CVH_HTID_W-1:0] proto_err_htid,
    input logic [          VICTIMS-1:0] vic_wr_req,
    input logic                         wr_issue_valid,
    input logic [  $clog2(VICTIMS)-1:0] wr_issue_vic,
    input logic                         wr_done_valid,
    input logic [  $clog2(VICTIMS)-1:0] wr_done_vic,
    input logic                         wr_done_retry,
    input logic [        `CVH_LA_W-1:0] hold_la,
    input logic                         hold_hit,
    input logic [          VICTIMS-1:0] rsv_reg,
    input logic [          VICTIMS-1:0] rcv_take_mask,
    input logic [        `CVH_LA_W-1:0] in_la_reg,
    input logic [       `CVH_CORES-1:0] in_src_reg,
    input logic [  $clog2(VICTIMS)-1:0] rsv_first_reg,
    input logic                         rcv_snp_req,
    input logic                         rcv_collect,
    input logic [       `CVH_CORES-1:0] rcv_owed_reg,
    input logic                         vic_snp_sent_valid,
    input logic [  $clog2(VICTIMS)-1:0] vic_snp_sent_vic,
    input logic [   `CVH_RSP_SLOTS-1:0] vic_rsp_valid,
    input logic [`CVH_RSP_SLOTS*$clog2(VICTIMS)-1:0] vic_rsp_vic,
    input logic [`CVH_RSP_SLOTS*`CVH_CORE_W-1:0] vic_rsp_src,
    input logic [                  1:0] rc_rsp_err_count,
    input logic [                  1:0] proto_rsp_count,
    input logic [      `CVH_HTID_W-1:0] proto_rsp_htid
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // --------------------------------------------------------------------------
  // Reference entry state
  // --------------------------------------------------------------------------
  logic   [  VICTIMS-1:0] occupied;
  logic   [  VICTIMS-1:0] issued;
  logic   [  VICTIMS-1:0] by_recall;
  int                     recall_allocs;
  int                     recall_frees;
  logic   [`CVH_LA_W-1:0] line          [VICTIMS];
  longint                 born          [VICTIMS];
  longint                 now;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      occupied      <= '0;
      issued        <= '0;
      by_recall     <= '0;
      recall_allocs <= 0;
      recall_frees  <= 0;
      now           <= 0;
    end else begin
      now <= now + 1;
      if (vic_alloc_valid) begin
        occupied[vic_free_idx]  <= 1'b1;
        issued[vic_free_idx]    <= 1'b0;
        by_recall[vic_free_idx] <= 1'b0;
        line[vic_free_idx]      <= vic_alloc_la;
        born[vic_free_idx]      <= now;
      end
      if (res_recall_valid) begin
        occupied[rc_pend_idx_reg]  <= 1'b1;
        issued[rc_pend_idx_reg]    <= 1'b0;
        by_recall[rc_pend_idx_reg] <= 1'b1;
        line[rc_pend_idx_reg]      <= res_recall_la;
        born[rc_pend_idx_reg]      <= now;
        recall_allocs              <= recall_allocs + 1;
      end
      for (int v = 0; v < VICTIMS; v++) begin
        if (rcv_take_mask[v]) begin
          occupied[v]  <= 1'b1;
          issued[v]    <= 1'b0;
          by_recall[v] <= 1'b0;
          line[v]      <= in_la_reg;
          born[v]      <= now;
        end
      end
      if (wr_issue_valid) issued[wr_issue_vic] <= 1'b1;
      if (wr_done_valid) begin
        occupied[wr_done_vic] <= wr_done_retry;
        issued[wr_done_vic]   <= 1'b0;
      end
      for (int v = 0; v < VICTIMS; v++) begin
        if (rc_free_mask[v]) occupied[v] <= 1'b0;
      end
      recall_frees <= recall_frees + $countones(
          rc_free_mask
      ) + int'(wr_done_valid && !wr_done_retry && by_recall[wr_done_vic]);
    end
  end

  // Requests that jump an older entry of the same line, and the expected hold
  logic [VICTIMS-1:0] jumped;
  logic               hold_expect;

  always_comb begin
    hold_expect = 1'b0;
    for (int v = 0; v < VICTIMS; v++) begin
      jumped[v] = 1'b0;
      if (occupied[v] && line[v] == hold_la) hold_expect = 1'b1;
      for (int u = 0; u < VICTIMS; u++) begin
        if (vic_wr_req[v] && u != v && occupied[u] && line[u] == line[v] && born[u] < born[v])
          jumped[v] = 1'b1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Allocation
  // --------------------------------------------------------------------------
  a_alloc_free :
  assert property (vic_alloc_valid |-> free_valid_reg && !occupied[vic_free_idx])
  else $error("%m: entry %0d allocated twice", vic_free_idx);

  a_offer_free :
  assert property (free_valid_reg |-> !occupied[vic_free_idx])
  else $error("%m: offered entry %0d is occupied", vic_free_idx);

  a_offer_stable :
  assert property (free_valid_reg && !vic_alloc_valid |=> free_valid_reg && $stable(vic_free_idx))
  else $error("%m: offered entry moved before use");

  a_free_count :
  assert property (int'(free_count_reg) == VICTIMS - $countones(occupied) - int'(rc_pend_valid_reg)
                   - $countones(rsv_reg & ~occupied))
  else $error("%m: free count %0d disagrees with the entries", free_count_reg);

  a_offer_kept :
  assert property (vic_free_valid |-> free_count_reg > 4)
  else $error("%m: WriteDataGo offered with %0d entries free", free_count_reg);

  // --------------------------------------------------------------------------
  // Recall entries
  // --------------------------------------------------------------------------
  a_offers_apart :
  assert property (free_valid_reg && rc_offer_valid_reg |-> vic_free_idx != rc_offer_idx_reg)
  else $error("%m: one entry offered for WriteDataGo and for recall");

  a_pend_apart :
  assert property (rc_pend_valid_reg |-> !(free_valid_reg && vic_free_idx == rc_pend_idx_reg)
                   && !(rc_offer_valid_reg && rc_offer_idx_reg == rc_pend_idx_reg))
  else $error("%m: pending recall entry %0d offered again", rc_pend_idx_reg);

  a_rc_offer_free :
  assert property (rc_offer_valid_reg |-> !occupied[rc_offer_idx_reg])
  else $error("%m: recall offer %0d is occupied", rc_offer_idx_reg);

  a_take_offered :
  assert property (recall_take |-> rc_offer_valid_reg)
  else $error("%m: recall taken with no entry offered");

  a_recall_fill :
  assert property (rc_pend_valid_reg == res_recall_valid)
  else $error("%m: recall result and pending entry out of step");

  a_recall_alloc_free :
  assert property (res_recall_valid |-> !occupied[rc_pend_idx_reg])
  else $error("%m: recall into occupied entry %0d", rc_pend_idx_reg);

  a_recall_valid_state :
  assert property (res_recall_valid |-> res_recall_state != `CVH_SF_I)
  else $error("%m: recall of an invalid entry");

  a_recall_free_once :
  assert property ((rc_free_mask & ~(occupied & by_recall & ~recalling)) == '0)
  else $error("%m: recall entry freed twice or while recalling");

  a_recall_count :
  assert property (recall_allocs - recall_frees == $countones(occupied & by_recall))
  else $error("%m: %0d recalls taken, %0d freed", recall_allocs, recall_frees);

  a_kind_matches :
  assert property ((occupied & (kind_recall_reg ^ by_recall)) == '0)
  else $error("%m: entry kind disagrees with its allocation");

  // A write never follows a recall of its line that is still collecting
  // responses, and a recall that frees without writing is no one's predecessor.
  logic wdg_on_recall;
  logic freed_pred;
  logic recall_line_twice;
  always_comb begin
    wdg_on_recall     = 1'b0;
    freed_pred        = 1'b0;
    recall_line_twice = 1'b0;
    for (int v = 0; v < VICTIMS; v++) begin
      if (vic_alloc_valid && recalling[v] && line[v] == vic_alloc_la) wdg_on_recall = 1'b1;
      if (occupied[v] && pred_valid_reg[v] && rc_free_mask[pred_idx_reg[v]]) freed_pred = 1'b1;
      for (int u = v + 1; u < VICTIMS; u++) begin
        if (recalling[v] && recalling[u] && line[u] == line[v]) recall_line_twice = 1'b1;
      end
    end
  end

  a_wdg_not_recalling :
  assert property (!wdg_on_recall)
  else $error("%m: WriteDataGo entry taken for a line in recall");

  a_free_not_pred :
  assert property (!freed_pred)
  else $error("%m: recall entry freed while a later entry waits on it");

  a_recall_line_once :
  assert property (!recall_line_twice)
  else $error("%m: two entries recall one line");

  // --------------------------------------------------------------------------
  // Data and ordering
  // --------------------------------------------------------------------------
  a_wdata_allocated :
  assert property (vd_wr_valid |-> occupied[vd_wr_entry])
  else $error("%m: WriteData into free entry %0d", vd_wr_entry);

  a_req_occupied :
  assert property ((vic_wr_req & ~occupied) == '0)
  else $error("%m: write request from a free entry");

  a_req_order :
  assert property (jumped == '0)
  else $error("%m: write request ahead of an older entry of its line");

  a_issue_once :
  assert property (wr_issue_valid |-> occupied[wr_issue_vic] && !issued[wr_issue_vic])
  else $error("%m: entry %0d issued twice or while free", wr_issue_vic);

  a_done_issued :
  assert property (wr_done_valid |-> issued[wr_done_vic])
  else $error("%m: response for entry %0d that was not issued", wr_done_vic);

  a_hold :
  assert property (hold_hit == hold_expect)
  else $error("%m: hold_hit %0b for line %h", hold_hit, hold_la);

  // --------------------------------------------------------------------------
  // Recall data
  // --------------------------------------------------------------------------
  localparam VIC_W = $clog2(VICTIMS);

  // Beats of recall data written since the entry was taken
  logic [1:0] kept[VICTIMS];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int v = 0; v < VICTIMS; v++) kept[v] <= 2'b00;
    end else begin
      if (res_recall_valid) kept[rc_pend_idx_reg] <= 2'b00;
      if (vd_wr_valid && occupied[vd_wr_entry] && by_recall[vd_wr_entry]) begin
        kept[vd_wr_entry][vd_wr_beat] <= 1'b1;
      end
    end
  end

  // SnpRespData on its line to a recalling entry from a core that the entry
  // does not wait for, and the last beat of a dirty one from a core that it
  // waits for when the entry already holds dirty data
  logic [VIC_W-1:0] in_entry;
  logic             recall_data;
  logic             stranger;
  logic             second_dirty;

  always_comb begin
    in_entry     = in_htid_reg[VIC_W-1:0];
    recall_data  = in_valid_reg && in_opcode_reg == `CVH_SDAT_SNP_DATA
                   && in_htid_reg[`CVH_HTID_KIND] == `CVH_HTID_VIC
                   && int'(in_htid_reg[`CVH_VIC_W-1:0]) < VICTIMS
                   && recalling[in_entry] && line[in_entry] == in_la_reg;
    stranger     = recall_data && !rc_dat_pending[in_entry];
    second_dirty = recall_data && rc_dat_pending[in_entry] && in_beat_reg && in_dirty_reg
                   && kept[in_entry][1];
  end

  a_recall_data_once :
  assert property (vd_wr_valid && occupied[vd_wr_entry] && by_recall[vd_wr_entry]
                   |-> !kept[vd_wr_entry][vd_wr_beat])
  else $error("%m: recall data written twice into entry %0d", vd_wr_entry);

  a_second_dirty_record :
  assert property (second_dirty |=> proto_err_valid && proto_err_code == 4'd7
                   && proto_err_htid == $past(in_htid_reg))
  else $error("%m: second dirty SnpRespData to entry %0d not recorded as code 7", $past(in_entry));

  a_stranger_record :
  assert property (stranger && in_beat_reg |=> proto_err_valid && proto_err_code == 4'd5
                   && proto_err_htid == $past(in_htid_reg))
  else $error("%m: SnpRespData to entry %0d from a core not waited for, not recorded as code 5",
              $past(in_entry));

  a_stranger_dropped :
  assert property (stranger |=> !vd_wr_valid)
  else $error("%m: SnpRespData to entry %0d from a core not waited for was written", $past(in_entry));

  // --------------------------------------------------------------------------
  // Set recovery answers
  // --------------------------------------------------------------------------
  localparam CORES = `CVH_CORES;
  localparam CORE_W = `CVH_CORE_W;
  localparam SLOTS = `CVH_RSP_SLOTS;

  // Cores that still owe their SnpResp to SnpInvalidateSet. Each core counts
  // its first SnpResp quoting the first entry, and any other is refused.
  logic [CORES-1:0] owed;
  logic [CORES-1:0] answered;
  int               refused;
  int               first_refused;

  always_comb begin
    answered      = '0;
    refused       = 0;
    first_refused = -1;
    for (int j = 0; j < SLOTS; j++) begin
      if (vic_rsp_valid[j] && rcv_collect && vic_rsp_vic[j*VIC_W+:VIC_W] == rsv_first_reg) begin
        if (owed[vic_rsp_src[j*CORE_W+:CORE_W]] && !answered[vic_rsp_src[j*CORE_W+:CORE_W]]) begin
          answered[vic_rsp_src[j*CORE_W+:CORE_W]] = 1'b1;
        end else begin
          refused++;
          if (first_refused < 0) first_refused = j;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) owed <= '0;
    else if (rcv_snp_req && vic_snp_sent_valid && vic_snp_sent_vic == rsv_first_reg) owed <= '1;
    else owed <= owed & ~answered;
  end

  a_rcv_owed :
  assert property (rcv_owed_reg == owed)
  else $error("%m: owed mask %h, cores still to answer SnpInvalidateSet %h", rcv_owed_reg, owed);

  // Refused SnpResp share the record of the recalls, and the first refused
  // slot names the entry
  a_rcv_refused_count :
  assert property (##1 int'(proto_rsp_count) == int'(rc_rsp_err_count) + $past(refused))
  else $error("%m: %0d refused answers reported, %0d expected", proto_rsp_count,
              int'(rc_rsp_err_count) + $past(refused));

  a_rcv_refused_entry :
  assert property (##1 $past(refused) > 0 && ($past(first_refused) == 0 || rc_rsp_err_count == 2'd0)
                   |-> proto_rsp_htid[`CVH_HTID_KIND] == `CVH_HTID_VIC
                       && int'(proto_rsp_htid[`CVH_VIC_W-1:0]) == int'($past(rsv_first_reg)))
  else $error("%m: refused SnpResp to SnpInvalidateSet reported for htid %0d", proto_rsp_htid);

  // Dirty SnpRespData to the first entry from a core that has sent its
  // SnpResp, marked at its first beat
  logic rcv_data;
  logic late_first;
  logic late_msg;

  always_comb begin
    rcv_data   = in_valid_reg && in_opcode_reg == `CVH_SDAT_SNP_DATA
                 && in_htid_reg[`CVH_HTID_KIND] == `CVH_HTID_VIC
                 && int'(in_htid_reg[`CVH_VIC_W-1:0]) == int'(rsv_first_reg) && rcv_collect;
    late_first = rcv_data && !in_beat_reg && in_dirty_reg && (owed & in_src_reg) == '0;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) late_msg <= 1'b0;
    else if (in_valid_reg && !in_beat_reg) late_msg <= late_first;
  end

  a_rcv_late_dropped :
  assert property (late_first || (rcv_data && in_beat_reg && late_msg) |=> !vd_wr_valid)
  else $error("%m: SnpRespData to SnpInvalidateSet written after its sender's SnpResp");

  a_rcv_late_record :
  assert property (rcv_data && in_beat_reg && in_dirty_reg && late_msg
                   |=> proto_err_valid && proto_err_code == 4'd5 && proto_err_htid == $past(in_htid_reg))
  else $error("%m: SnpRespData to SnpInvalidateSet after its sender's SnpResp not recorded as code 5");

  // --------------------------------------------------------------------------
  // Credits
  // --------------------------------------------------------------------------
  int credits;

  always_ff @(posedge clk) begin
    if (!rst_n) credits <= 0;
    else credits <= credits + int'(s_dat_crd) - int'(s_dat_valid && s_dat_ready && s_dat_beat);
  end

  a_credit_limit :
  assert property (credits <= `CVH_CRD_DAT)
  else $error("%m: %0d s_dat credits outstanding", credits);

endmodule

bind cvh_victim cvh_victim_chk #(
    .VICTIMS(VICTIMS)
) u_victim_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .vic_free_valid    (vic_free_valid),
    .vic_free_idx      (vic_free_idx),
    .free_valid_reg    (free_valid_reg),
    .free_count_reg    (free_count_reg),
    .rc_offer_valid_reg(rc_offer_valid_reg),
    .rc_offer_idx_reg  (rc_offer_idx_reg),
    .rc_pend_valid_reg (rc_pend_valid_reg),
    .rc_pend_idx_reg   (rc_pend_idx_reg),
    .recall_take       (recall_take),
    .res_recall_valid  (res_recall_valid),
    .res_recall_la     (res_recall_la),
    .res_recall_state  (res_recall_state),
    .recalling         (recalling),
    .rc_dat_pending    (rc_dat_pending),
    .kind_recall_reg   (kind_recall_reg),
    .rc_free_mask      (rc_free_mask),
    .pred_valid_reg    (pred_valid_reg),
    .pred_idx_reg      (pred_idx_reg),
    .vic_alloc_valid   (vic_alloc_valid),
    .vic_alloc_la      (vic_alloc_la),
    .s_dat_valid       (s_dat_valid),
    .s_dat_ready       (s_dat_ready),
    .s_dat_beat        (s_dat_beat),
    .s_dat_crd         (s_dat_crd),
    .vd_wr_valid       (vd_wr_valid),
    .vd_wr_entry       (vd_wr_row[VIC_W:1]),
    .vd_wr_beat        (vd_wr_row[0]),
    .in_valid_reg      (in_valid_reg),
    .in_beat_reg       (in_beat_reg),
    .in_opcode_reg     (in_opcode_reg),
    .in_htid_reg       (in_htid_reg),
    .in_dirty_reg      (in_dirty_reg),
    .proto_err_valid   (proto_err_valid),
    .proto_err_code    (proto_err_code),
    .proto_err_htid    (proto_err_htid),
    .vic_wr_req        (vic_wr_req),
    .wr_issue_valid    (wr_issue_valid),
    .wr_issue_vic      (wr_issue_vic),
    .wr_done_valid     (wr_done_valid),
    .wr_done_vic       (wr_done_vic),
    .wr_done_retry     (wr_done_retry),
    .hold_la           (hold_la),
    .hold_hit          (hold_hit),
    .rsv_reg           (rsv_reg),
    .rcv_take_mask     (rcv_take_mask),
    .in_la_reg         (in_la_reg),
    .in_src_reg        (in_src_reg),
    .rsv_first_reg     (rsv_first_reg),
    .rcv_snp_req       (rcv_snp_req),
    .rcv_collect       (rcv_collect),
    .rcv_owed_reg      (rcv_owed_reg),
    .vic_snp_sent_valid(vic_snp_sent_valid),
    .vic_snp_sent_vic  (vic_snp_sent_vic),
    .vic_rsp_valid     (vic_rsp_valid),
    .vic_rsp_vic       (vic_rsp_vic),
    .vic_rsp_src       (vic_rsp_src),
    .rc_rsp_err_count  (rc_rsp_err_count),
    .proto_rsp_count   (proto_rsp_count),
    .proto_rsp_htid    (proto_rsp_htid)
);
