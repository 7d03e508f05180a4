// ============================================================================
// cvh_victim_recall_chk.sv
// Recall response counts and line hazards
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
    input logic [                       VICTIMS-1:0] finish,
    input logic                                      snp_sent_valid,
    input logic [               $clog2(VICTIMS)-1:0] snp_sent_vic,
    input logic [                `CVH_RSP_SLOTS-1:0] rsp_valid,
    input logic [`CVH_RSP_SLOTS*$clog2(VICTIMS)-1:0] rsp_vic,
    input logic                                      drsp_valid,
    input logic [               $clog2(VICTIMS)-1:0] drsp_vic,
    input logic                                      drsp_dirty,
    input logic [                       VICTIMS-1:0] dirty_reg,
    input logic                                      alloc_hit,
    input logic [                       VICTIMS-1:0] alloc_match,
    input logic [                       VICTIMS-1:0] query_match
);

  localparam VIC_W = $clog2(VICTIMS);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // ==========================================================================
  // Reference counts
  // ==========================================================================

  int expected[VICTIMS];
  int received[VICTIMS];
  logic [VICTIMS-1:0] sent;

  function automatic int hits_of(int v);
    int n;
    n = int'(drsp_valid && int'(drsp_vic) == v);
    for (int j = 0; j < `CVH_RSP_SLOTS; j++) begin
      if (rsp_valid[j] && int'(rsp_vic[j*VIC_W+:VIC_W]) == v) n++;
    end
    return n;
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sent <= '0;
      for (int v = 0; v < VICTIMS; v++) begin
        expected[v] <= 0;
        received[v] <= 0;
      end
    end else begin
      for (int v = 0; v < VICTIMS; v++) begin
        received[v] <= received[v] + hits_of(v);
        if (snp_sent_valid && int'(snp_sent_vic) == v) sent[v] <= 1'b1;
        if (alloc_valid && int'(alloc_vic) == v) begin
          expected[v] <= $countones(alloc_presence);
          received[v] <= 0;
          sent[v]     <= 1'b0;
        end
      end
    end
  end

  logic over;
  logic early;
  logic short;
  always_comb begin
    over  = 1'b0;
    early = 1'b0;
    short = 1'b0;
    for (int v = 0; v < VICTIMS; v++) begin
      if (recall_reg[v] && received[v] + hits_of(v) > expected[v]) over = 1'b1;
      if (hits_of(v) != 0 && !sent[v]) early = 1'b1;
      if (finish[v] && received[v] != expected[v]) short = 1'b1;
    end
  end

  a_rsp_bound :
  assert property (!over)
  else $error("%m: more recall responses than cores in the presence vector");

  // Input assumption: a core answers only a snoop it has received
  a_rsp_after_snoop :
  assert property (!early)
  else $error("%m: recall response before its SnpRecall was sent");

  a_finish_all :
  assert property (!short)
  else $error("%m: recall finished before every response arrived");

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
    .finish        (finish),
    .snp_sent_valid(snp_sent_valid),
    .snp_sent_vic  (snp_sent_vic),
    .rsp_valid     (rsp_valid),
    .rsp_vic       (rsp_vic),
    .drsp_valid    (drsp_valid),
    .drsp_vic      (drsp_vic),
    .drsp_dirty    (drsp_dirty),
    .dirty_reg     (dirty_reg),
    .alloc_hit     (alloc_hit),
    .alloc_match   (alloc_match),
    .query_match   (query_match)
);
