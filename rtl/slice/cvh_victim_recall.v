// ============================================================================
// cvh_victim_recall.v
// Recall snoops, responses and line hazards of victim entries
// ============================================================================
`include "cvh_defs.vh"

module cvh_victim_recall #(
    parameter VICTIMS = 64
) (
    input wire clk,
    input wire rst_n,

    // Entry taken by a recall
    input wire                       alloc_valid,
    input wire [$clog2(VICTIMS)-1:0] alloc_vic,
    input wire [      `CVH_LA_W-1:0] alloc_la,
    input wire [     `CVH_CORES-1:0] alloc_presence,

    // Entry lines
    input wire [VICTIMS*`CVH_LA_W-1:0] la,

    // SnpRecall sent
    input wire                       snp_sent_valid,
    input wire [$clog2(VICTIMS)-1:0] snp_sent_vic,

    // Responses on s_rsp, per slot
    input wire [                `CVH_RSP_SLOTS-1:0] rsp_valid,
    input wire [`CVH_RSP_SLOTS*$clog2(VICTIMS)-1:0] rsp_vic,

    // SnpRespData on s_dat, on its second beat
    input wire                       drsp_valid,
    input wire [$clog2(VICTIMS)-1:0] drsp_vic,
    input wire                       drsp_dirty,

    // Entry state
    output wire [           VICTIMS-1:0] recalling,
    output wire [           VICTIMS-1:0] finish,
    output wire [           VICTIMS-1:0] dirty,
    output wire [           VICTIMS-1:0] snp_req,

    // Snoop line and targets, read every cycle and valid in the next
    input  wire [$clog2(VICTIMS)-1:0] snp_rd_vic,
    output wire [      `CVH_LA_W-1:0] snp_rd_la,
    output wire [     `CVH_CORES-1:0] snp_rd_targets,

    // Hazard on a newly allocated tracker, same cycle
    input  wire [      `CVH_LA_W-1:0] trk_la,
    output wire                       alloc_hit,
    output reg  [$clog2(VICTIMS)-1:0] alloc_hit_vic,

    // Hazard on a lookup in P1, registered
    input  wire [      `CVH_LA_W-4:0] query_line,
    output wire                       query_hit,
    output wire [$clog2(VICTIMS)-1:0] query_vic,

    output wire proto_err_valid
);

  localparam VIC_W = $clog2(VICTIMS);
  localparam LA_W = `CVH_LA_W;
  localparam CORES = `CVH_CORES;
  localparam SLOTS = `CVH_RSP_SLOTS;
  localparam CNT_W = $clog2(CORES + 1);

  function [CNT_W-1:0] ones;
    input [CORES-1:0] vector;
    integer i;
    begin
      ones = {CNT_W{1'b0}};
      for (i = 0; i < CORES; i = i + 1) begin
        ones = ones + {{(CNT_W - 1) {1'b0}}, vector[i]};
      end
    end
  endfunction

  // ==========================================================================
  // Entry registers
  // ==========================================================================

  reg  [      VICTIMS-1:0] recall_reg;
  reg  [      VICTIMS-1:0] snp_req_reg;
  reg  [      VICTIMS-1:0] dirty_reg;
  reg  [VICTIMS*CNT_W-1:0] count_reg;

  wire [        CNT_W-1:0] alloc_count = ones(alloc_presence);

  // ==========================================================================
  // Response count
  // ==========================================================================

  reg  [      VICTIMS-1:0] finish_now;
  reg  [      VICTIMS-1:0] over;
  reg  [      VICTIMS-1:0] stray;
  reg  [      VICTIMS-1:0] recall_next;
  reg  [      VICTIMS-1:0] snp_req_next;
  reg  [      VICTIMS-1:0] dirty_next;
  reg  [VICTIMS*CNT_W-1:0] count_next;

  always @* begin : p_count
    integer v;
    integer j;
    reg [1:0] hits;
    reg [CNT_W-1:0] count;
    recall_next  = recall_reg;
    snp_req_next = snp_req_reg;
    dirty_next   = dirty_reg;
    count_next   = count_reg;
    for (v = 0; v < VICTIMS; v = v + 1) begin
      count = count_reg[v*CNT_W+:CNT_W];

      // Up to two responses on s_rsp and one on s_dat
      hits  = {1'b0, drsp_valid && (drsp_vic == v[VIC_W-1:0])};
      for (j = 0; j < SLOTS; j = j + 1) begin
        if (rsp_valid[j] && (rsp_vic[j*VIC_W+:VIC_W] == v[VIC_W-1:0])) begin
          hits = hits + 2'd1;
        end
      end
      over[v]       = recall_reg[v] && ({{(CNT_W - 2) {1'b0}}, hits} > count);
      stray[v]      = !recall_reg[v] && (hits != 2'd0);
      finish_now[v] = recall_reg[v] && !snp_req_reg[v] && (count == {CNT_W{1'b0}});

      if (recall_reg[v]) begin
        count_next[v*CNT_W+:CNT_W] = over[v] ? {CNT_W{1'b0}} : count - {{(CNT_W - 2) {1'b0}}, hits};
      end
      if (drsp_valid && drsp_dirty && (drsp_vic == v[VIC_W-1:0]) && recall_reg[v]) begin
        dirty_next[v] = 1'b1;
      end
      if (snp_sent_valid && (snp_sent_vic == v[VIC_W-1:0])) begin
        snp_req_next[v] = 1'b0;
      end
      if (finish_now[v]) begin
        recall_next[v] = 1'b0;
      end

      // Allocation
      if (alloc_valid && (alloc_vic == v[VIC_W-1:0])) begin
        recall_next[v]             = 1'b1;
        snp_req_next[v]            = |alloc_presence;
        dirty_next[v]              = 1'b0;
        count_next[v*CNT_W+:CNT_W] = alloc_count;
      end
    end
  end

  reg proto_err_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      recall_reg    <= {VICTIMS{1'b0}};
      snp_req_reg   <= {VICTIMS{1'b0}};
      dirty_reg     <= {VICTIMS{1'b0}};
      count_reg     <= {(VICTIMS * CNT_W) {1'b0}};
      proto_err_reg <= 1'b0;
    end else begin
      recall_reg    <= recall_next;
      snp_req_reg   <= snp_req_next;
      dirty_reg     <= dirty_next;
      count_reg     <= count_next;
      proto_err_reg <= |{over, stray};
    end
  end

  // Line and targets of the SnpRecall, read only by the snoop sender
  cvh_ram_1r1w #(
      .WIDTH(LA_W + CORES),
      .DEPTH(VICTIMS)
  ) u_snoop (
      .clk  (clk),
      .wen  (alloc_valid),
      .waddr(alloc_vic),
      .wdata({alloc_la, alloc_presence}),
      .ren  (1'b1),
      .raddr(snp_rd_vic),
      .rdata({snp_rd_la, snp_rd_targets})
  );

  assign recalling       = recall_reg;
  assign finish          = finish_now;
  assign dirty           = dirty_reg;
  assign snp_req         = snp_req_reg;
  assign proto_err_valid = proto_err_reg;

  // ==========================================================================
  // Line hazards
  // ==========================================================================

  // LA[2:0] follow from the rest of the line within one slice, so the lookup
  // query compares LA[41:3] only.
  reg [VICTIMS-1:0] alloc_match;
  reg [VICTIMS-1:0] query_match;

  always @* begin : p_match
    integer v;
    reg [LA_W-1:0] line;
    for (v = 0; v < VICTIMS; v = v + 1) begin
      line           = la[v*LA_W+:LA_W];
      alloc_match[v] = recall_reg[v] && (line == trk_la);
      query_match[v] = recall_reg[v] && (line[LA_W-1:3] == query_line);
    end
  end

  // At most one recalling entry holds a line
  reg [VIC_W-1:0] query_idx;

  always @* begin : p_encode
    integer v;
    alloc_hit_vic = {VIC_W{1'b0}};
    query_idx     = {VIC_W{1'b0}};
    for (v = 0; v < VICTIMS; v = v + 1) begin
      if (alloc_match[v]) alloc_hit_vic = alloc_hit_vic | v[VIC_W-1:0];
      if (query_match[v]) query_idx = query_idx | v[VIC_W-1:0];
    end
  end

  assign alloc_hit = |alloc_match;

  reg             query_hit_reg;
  reg [VIC_W-1:0] query_vic_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      query_hit_reg <= 1'b0;
      query_vic_reg <= {VIC_W{1'b0}};
    end else begin
      query_hit_reg <= |query_match;
      query_vic_reg <= query_idx;
    end
  end

  assign query_hit = query_hit_reg;
  assign query_vic = query_vic_reg;

endmodule
