// ============================================================================
// cvh_victim_recall_chk.sv
// Recall pending masks and line hazards
// ============================================================================
`include "cvh_defs.vh"

module cvh_victim_recall_chk #(
    parameter VICTIMS = 64
) (
    input logic                                      clk,
    input logic                                      rst_n,
    input logic                                      alloc_valid,
    input logic [               $clog2(VICTIMS)-1:0] alloc_vic,
    input logic [                    `CVH_CORES-1:0] alloc_presence,
    input logic [                       VICTIMS-1:0] recall_reg,
    input logic [                       VICTIMS-1:0] snp_req_reg,
    input logic [            VICTIMS*`CVH_CORES-1:0] pending_reg,
    input logic [                       VICTIMS-1:0] finish,
    input logic                                      snp_sent_valid,
    input logic [               $clog2(VICTIMS)-1:0] snp_sent_vic,
    input logic [                `CVH_RSP_SLOTS-1:0] rsp_valid,
    input logic [`CVH_RSP_SLOTS*$clog2(VICTIMS)-1:0] rsp_vic,
    input logic [    `CVH_RSP_SLOTS*`CVH_CORE_W-1:0] rsp_src,
    input logic [                    `CVH_CORES-1:0] dat_src,
    input logic [                       VICTIMS-1:0] dat_pending,
    input logic                                      drsp_valid,
    input logic [               $clog2(VICTIMS)-1:0] drsp_vic,
    input logic                                      drsp_dirty,
    input logic [                       VICTIMS-1:0] dirty_reg,
    input logic [                               1:0] rsp_err_count,
    input logic [               $clog2(VICTIMS)-1:0] rsp_err_vic,
    input logic                                      alloc_hit,
    input logic [                       VICTIMS-1:0] alloc_match,
    input logic [                       VICTIMS-1:0] query_match
);

  localparam VIC_W = $clog2(VICTIMS);
  localparam CORES = `CVH_CORES;
  localparam CORE_W = `CVH_CORE_W;
  localparam SLOTS = `CVH_RSP_SLOTS;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // ==========================================================================
  // Reference answers
  // ==========================================================================

  // Cores that still owe an answer, per entry
  logic [CORES-1:0] owed[VICTIMS];
  logic [VICTIMS-1:0] sent;

  // This cycle's answers in order, s_dat first, then the slots. An answer
  // counts when its core still owes one, so the later of two from one core
  // is refused.
  logic [CORES-1:0] owed_after[VICTIMS];
  int               refused;
  int               first_refused;
  logic             dat_unowed;
  logic             early;

  always_comb begin
    for (int v = 0; v < VICTIMS; v++) owed_after[v] = owed[v];
    refused       = 0;
    first_refused = -1;
    dat_unowed    = 1'b0;
    early         = 1'b0;
    if (drsp_valid) begin
      if ((owed_after[drsp_vic] & dat_src) == '0) dat_unowed = 1'b1;
      if (!sent[drsp_vic]) early = 1'b1;
      owed_after[drsp_vic] = owed_after[drsp_vic] & ~dat_src;
    end
    for (int j = 0; j < SLOTS; j++) begin
      int v;
      logic [CORE_W-1:0] c;
      v = int'(rsp_vic[j*VIC_W+:VIC_W]);
      c = rsp_src[j*CORE_W+:CORE_W];
      if (rsp_valid[j]) begin
        if (owed_after[v][c]) begin
          owed_after[v][c] = 1'b0;
          if (!sent[v]) early = 1'b1;
        end else begin
          refused++;
          if (first_refused < 0) first_refused = v;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sent <= '0;
      for (int v = 0; v < VICTIMS; v++) owed[v] <= '0;
    end else begin
      for (int v = 0; v < VICTIMS; v++) begin
        owed[v] <= owed_after[v];
        if (snp_sent_valid && int'(snp_sent_vic) == v) sent[v] <= 1'b1;
        if (alloc_valid && int'(alloc_vic) == v) begin
          owed[v] <= alloc_presence;
          sent[v] <= alloc_presence == '0;
        end
      end
    end
  end

  logic mask_wrong;
  logic dat_wrong;
  logic short;
  logic late;
  logic stale;
  always_comb begin
    mask_wrong = 1'b0;
    dat_wrong  = 1'b0;
    short      = 1'b0;
    late       = 1'b0;
    stale      = 1'b0;
    for (int v = 0; v < VICTIMS; v++) begin
      if (pending_reg[v*CORES+:CORES] != owed[v]) mask_wrong = 1'b1;
      if (dat_pending[v] != ((owed[v] & dat_src) != '0)) dat_wrong = 1'b1;
      if (finish[v] && (owed[v] != '0 || !sent[v])) short = 1'b1;
      if (recall_reg[v] && sent[v] && owed[v] == '0 && !finish[v]) late = 1'b1;
      if (!recall_reg[v] && owed[v] != '0) stale = 1'b1;
    end
  end

  a_mask :
  assert property (!mask_wrong)
  else $error("%m: pending mask differs from the cores that still owe an answer");

  a_dat_pending :
  assert property (!dat_wrong)
  else $error("%m: entries waiting for the s_dat sender misreported");

  // Input rule: the victim passes on only SnpRespData from a core still owed
  a_dat_owed :
  assert property (!dat_unowed)
  else $error("%m: SnpRespData taken for entry %0d from a core that owes none", drsp_vic);

  // Input assumption: a core answers only a snoop it has received
  a_rsp_after_snoop :
  assert property (!early)
  else $error("%m: recall response before its SnpRecall was sent");

  a_refused_count :
  assert property (##1 int'(rsp_err_count) == $past(refused))
  else $error("%m: %0d refused answers reported, %0d expected", rsp_err_count, $past(refused));

  a_refused_entry :
  assert property (##1 rsp_err_count != 2'd0 |-> int'(rsp_err_vic) == $past(first_refused))
  else $error("%m: refused answer reported for entry %0d", rsp_err_vic);

  a_finish_all :
  assert property (!short)
  else $error("%m: recall finished before every snooped core answered");

  a_finish_due :
  assert property (!late)
  else $error("%m: recall still open after every snooped core answered");

  a_owed_recalling :
  assert property (!stale)
  else $error("%m: an entry that is not recalling still waits for answers");

  a_alloc_idle :
  assert property (alloc_valid |-> !recall_reg[alloc_vic])
  else $error("%m: recall into entry %0d that is still recalling", alloc_vic);

  a_one_dirty :
  assert property (drsp_valid && drsp_dirty |-> !dirty_reg[drsp_vic])
  else $error("%m: second dirty SnpRespData counted for entry %0d", drsp_vic);

  a_sent_once :
  assert property (snp_sent_valid |-> snp_req_reg[snp_sent_vic] && recall_reg[snp_sent_vic])
  else $error("%m: SnpRecall sent for entry %0d with none waiting", snp_sent_vic);

  // ==========================================================================
  // Hazard compares
  // ==========================================================================

  a_alloc_one_match :
  assert property ($onehot0(alloc_match))
  else $error("%m: a new request matches two recalling entries");

  a_query_one_match :
  assert property ($onehot0(query_match))
  else $error("%m: a lookup matches two recalling entries");

  a_alloc_hit_or :
  assert property (alloc_hit == |alloc_match);

endmodule

bind cvh_victim_recall cvh_victim_recall_chk #(
    .VICTIMS(VICTIMS)
) u_cvh_victim_recall_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .alloc_valid   (alloc_valid),
    .alloc_vic     (alloc_vic),
    .alloc_presence(alloc_presence),
    .recall_reg    (recall_reg),
    .snp_req_reg   (snp_req_reg),
    .pending_reg   (pending_reg),
    .finish        (finish),
    .snp_sent_valid(snp_sent_valid),
    .snp_sent_vic  (snp_sent_vic),
    .rsp_valid     (rsp_valid),
    .rsp_vic       (rsp_vic),
    .rsp_src       (rsp_src),
    .dat_src       (dat_src),
    .dat_pending   (dat_pending),
    .drsp_valid    (drsp_valid),
    .drsp_vic      (drsp_vic),
    .drsp_dirty    (drsp_dirty),
    .dirty_reg     (dirty_reg),
    .rsp_err_count (rsp_err_count),
    .rsp_err_vic   (rsp_err_vic),
    .alloc_hit     (alloc_hit),
    .alloc_match   (alloc_match),
    .query_match   (query_match)
);
