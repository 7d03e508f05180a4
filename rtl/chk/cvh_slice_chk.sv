// ============================================================================
// cvh_slice_chk.sv
// Assertions on the inbound lanes of one slice
// ============================================================================
`include "cvh_defs.vh"

module cvh_slice_chk #(
    parameter SF_SETS  = 8192,
    parameter TRACKERS = 64,
    parameter VICTIMS  = 64
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        s_req_valid,
    input logic                        s_req_ready,
    input logic [   `CVH_REQ_OP_W-1:0] s_req_opcode,
    input logic [`CVH_REQ_CLASSES-1:0] s_req_crd,
    input logic                        s_dat_valid,
    input logic                        s_dat_ready,
    input logic [  `CVH_SDAT_OP_W-1:0] s_dat_opcode,
    input logic [     `CVH_HTID_W-1:0] s_dat_htid,
    input logic [     `CVH_CORE_W-1:0] s_dat_src,
    input logic                        s_dat_dirty,
    input logic                        s_dat_beat,
    input logic                        s_dat_crd,

    // Snoop data intake of the trackers and the home operations
    input logic                        dfirst_valid,
    input logic [$clog2(TRACKERS)-1:0] dfirst_trk,
    input logic                        dfirst_taken,
    input logic                        drsp_valid,
    input logic [$clog2(TRACKERS)-1:0] drsp_trk,
    input logic [        TRACKERS-1:0] hop_snp_want,
    input logic [        TRACKERS-1:0] hop_snp_got,

    // Trackers and victim entries
    input logic [                TRACKERS-1:0] trk_valid,
    input logic [                TRACKERS-1:0] trk_resolved,
    input logic [                TRACKERS-1:0] trk_hold,
    input logic [      TRACKERS*`CVH_LA_W-1:0] trk_la,
    input logic [TRACKERS*$clog2(SF_SETS)-1:0] trk_set,
    input logic [              TRACKERS*4-1:0] trk_way,
    input logic [                 VICTIMS-1:0] vic_recalling,
    input logic [       VICTIMS*`CVH_LA_W-1:0] vic_la,
    input logic                                recall_take,
    input logic [         $clog2(SF_SETS)-1:0] p4_set,
    input logic [                         3:0] p4_way,

    // Victim offer
    input logic [$clog2(VICTIMS)-1:0] vic_free_idx,
    input logic                       egr_vic_alloc_valid,
    input logic                       hop_vic_alloc_valid,
    input logic                       egr_vic_free_named,
    input logic [    `CVH_HTID_W-1:0] m_rsp_htid,
    input logic [     `CVH_VIC_W-1:0] sf_wait_vic
);

  localparam CLASSES = `CVH_REQ_CLASSES;

  // ==========================================================================
  // Request lane
  // ==========================================================================

  // Input assumption: the crossbar never offers a transfer the slice is not ready for
  a_req_no_valid_unready :
  assert property (@(posedge clk) disable iff (!rst_n) s_req_valid |-> s_req_ready)
  else $error("s_req_valid while s_req_ready is low");

  // Credit class of each request opcode. An unknown opcode spends a read
  // credit, and the ingress returns it like any read.
  logic [CLASSES-1:0] req_class_hit;
  always_comb begin
    req_class_hit = '0;
    case (s_req_opcode)
      `CVH_REQ_WRITE_BACK, `CVH_REQ_EVICT: req_class_hit[`CVH_CLASS_WREVICT] = 1'b1;
      `CVH_REQ_ATOMIC: req_class_hit[`CVH_CLASS_ATOMIC] = 1'b1;
      default: req_class_hit[`CVH_CLASS_READ] = 1'b1;
    endcase
  end

  wire req_take = s_req_valid && s_req_ready;

  // Credits held by the sender per class: returned pulses minus transfers
  logic [3:0] req_credits[CLASSES];
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int c = 0; c < CLASSES; c++) req_credits[c] <= '0;
    end else begin
      for (int c = 0; c < CLASSES; c++) begin
        req_credits[c] <= req_credits[c] + 4'(s_req_crd[c]) - 4'(req_take && req_class_hit[c]);
      end
    end
  end

  a_req_read_credit :
  assert property (@(posedge clk) disable iff (!rst_n)
                   req_take && req_class_hit[`CVH_CLASS_READ] |-> req_credits[`CVH_CLASS_READ] != '0)
  else $error("read request without a credit");

  a_req_wrevict_credit :
  assert property (@(posedge clk) disable iff (!rst_n)
                   req_take && req_class_hit[`CVH_CLASS_WREVICT]
                   |-> req_credits[`CVH_CLASS_WREVICT] != '0)
  else $error("write-evict request without a credit");

  a_req_atomic_credit :
  assert property (@(posedge clk) disable iff (!rst_n)
                   req_take && req_class_hit[`CVH_CLASS_ATOMIC]
                   |-> req_credits[`CVH_CLASS_ATOMIC] != '0)
  else $error("atomic request without a credit");

  a_req_read_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
                   req_credits[`CVH_CLASS_READ] <= `CVH_CRD_READ)
  else $error("more read credits returned than the buffer holds");

  a_req_wrevict_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
                   req_credits[`CVH_CLASS_WREVICT] <= `CVH_CRD_WREVICT)
  else $error("more write-evict credits returned than the buffer holds");

  a_req_atomic_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
                   req_credits[`CVH_CLASS_ATOMIC] <= `CVH_CRD_ATOMIC)
  else $error("more atomic credits returned than the buffer holds");

  // ==========================================================================
  // Data lane
  // ==========================================================================

  a_dat_no_valid_unready :
  assert property (@(posedge clk) disable iff (!rst_n) s_dat_valid |-> s_dat_ready)
  else $error("s_dat_valid while s_dat_ready is low");

  wire dat_take = s_dat_valid && s_dat_ready;

  // Beat 1 follows beat 0 of the same message with the header held
  logic dat_mid_reg;
  logic [`CVH_SDAT_OP_W+`CVH_HTID_W+`CVH_CORE_W:0] dat_header_reg;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dat_mid_reg    <= 1'b0;
      dat_header_reg <= '0;
    end else if (dat_take) begin
      dat_mid_reg    <= !s_dat_beat;
      dat_header_reg <= {s_dat_opcode, s_dat_htid, s_dat_src, s_dat_dirty};
    end
  end

  a_dat_beat_order :
  assert property (@(posedge clk) disable iff (!rst_n) dat_take |-> s_dat_beat == dat_mid_reg)
  else $error("s_dat beats out of order");

  a_dat_header_held :
  assert property (@(posedge clk) disable iff (!rst_n)
                   dat_take && s_dat_beat |->
                   {s_dat_opcode, s_dat_htid, s_dat_src, s_dat_dirty} == dat_header_reg)
  else $error("s_dat header changed on beat 1");

  // One credit per message, spent on beat 0
  logic [3:0] dat_credits;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dat_credits <= '0;
    end else begin
      dat_credits <= dat_credits + 4'(s_dat_crd) - 4'(dat_take && !s_dat_beat);
    end
  end

  a_dat_credit :
  assert property (@(posedge clk) disable iff (!rst_n)
                   dat_take && !s_dat_beat |-> dat_credits != '0)
  else $error("s_dat message without a credit");

  a_dat_credit_bound :
  assert property (@(posedge clk) disable iff (!rst_n) dat_credits <= `CVH_CRD_DAT)
  else $error("more s_dat credits returned than the lane holds");

  // A SnpRespData for a tracker is judged at its first beat and counted at
  // its drsp pulse, with any number of idle cycles between its beats. A line
  // that the snoop data buffer keeps at the first beat is present by the
  // pulse.
  logic                        snp_open_reg;
  logic                        snp_kept_reg;
  logic [$clog2(TRACKERS)-1:0] snp_trk_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      snp_open_reg <= 1'b0;
      snp_kept_reg <= 1'b0;
    end else if (dfirst_valid) begin
      snp_open_reg <= 1'b1;
      snp_kept_reg <= dfirst_taken && hop_snp_want[dfirst_trk] && !hop_snp_got[dfirst_trk];
    end else if (drsp_valid) begin
      snp_open_reg <= 1'b0;
      snp_kept_reg <= 1'b0;
    end
    if (dfirst_valid) begin
      snp_trk_reg <= dfirst_trk;
    end
  end

  a_dat_drsp_paired :
  assert property (@(posedge clk) disable iff (!rst_n)
                   drsp_valid |-> snp_open_reg && drsp_trk == snp_trk_reg)
  else $error("SnpRespData for tracker %0d counted without its first beat", drsp_trk);

  a_dat_first_after_drsp :
  assert property (@(posedge clk) disable iff (!rst_n)
                   dfirst_valid && snp_open_reg |-> drsp_valid)
  else $error("SnpRespData for tracker %0d judged before the message ahead of it was counted",
              dfirst_trk);

  a_dat_snoop_line_whole :
  assert property (@(posedge clk) disable iff (!rst_n)
                   drsp_valid && snp_kept_reg |-> hop_snp_got[drsp_trk])
  else $error("snoop data for tracker %0d kept at its first beat but not captured whole", drsp_trk);

  // ==========================================================================
  // Recall
  // ==========================================================================

  localparam LA_W = `CVH_LA_W;
  localparam SET_W = $clog2(SF_SETS);

  // A looked-up tracker on a recalling line, and a victim way held by a tracker
  logic recall_line_live;
  logic victim_way_held;
  always_comb begin
    recall_line_live = 1'b0;
    victim_way_held  = 1'b0;
    for (int t = 0; t < TRACKERS; t++) begin
      if (recall_take && trk_valid[t] && trk_hold[t] && trk_set[t*SET_W+:SET_W] == p4_set
          && trk_way[t*4+:4] == p4_way) begin
        victim_way_held = 1'b1;
      end
      for (int v = 0; v < VICTIMS; v++) begin
        if (vic_recalling[v] && trk_valid[t] && trk_resolved[t]
            && trk_la[t*LA_W+:LA_W] == vic_la[v*LA_W+:LA_W]) begin
          recall_line_live = 1'b1;
        end
      end
    end
  end

  a_recall_no_live_tracker :
  assert property (@(posedge clk) disable iff (!rst_n) !recall_line_live)
  else $error("a tracker has been looked up on a line in recall");

  a_victim_way_free :
  assert property (@(posedge clk) disable iff (!rst_n) !victim_way_held)
  else $error("victim way %0d of set %0h is held by a live tracker", p4_way, p4_set);

  // ==========================================================================
  // Victim offer
  // ==========================================================================

  a_vic_alloc_one :
  assert property (@(posedge clk) disable iff (!rst_n) !(egr_vic_alloc_valid && hop_vic_alloc_valid))
  else $error("WriteDataGo and a home copy allocate victim entry %0d together", vic_free_idx);

  // The entry named by a waiting WriteDataGo stays on offer until it is sent
  a_vic_named_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
                   egr_vic_free_named |-> m_rsp_htid == {`CVH_HTID_VIC, `CVH_VIC_W'(vic_free_idx)})
  else $error("WriteDataGo names victim entry %0h, offer moved to %0d", m_rsp_htid, vic_free_idx);

  // The snoop filter names only victim entries that the slice has
  a_sf_wait_vic_known :
  assert property (@(posedge clk) disable iff (!rst_n) int'(sf_wait_vic) < VICTIMS)
  else $error("snoop filter names victim entry %0d of %0d", sf_wait_vic, VICTIMS);

endmodule

bind cvh_slice cvh_slice_chk #(
    .SF_SETS (SF_SETS),
    .TRACKERS(TRACKERS),
    .VICTIMS (VICTIMS)
) u_cvh_slice_chk (
    .*,
    .trk_valid    (u_tracker.u_entry.valid_reg),
    .trk_resolved (u_tracker.u_flow.resolved_reg),
    .trk_hold     (u_tracker.u_entry.hold_reg),
    .trk_la       (trk_la),
    .trk_set      (u_tracker.u_entry.set_reg),
    .trk_way      (u_tracker.u_entry.way_reg),
    .vic_recalling(vic_recalling),
    .vic_la       (vic_la),
    .recall_take  (recall_take),
    .p4_set       (u_sf.p4_set_reg),
    .p4_way       (u_sf.p4_way_reg)
);
