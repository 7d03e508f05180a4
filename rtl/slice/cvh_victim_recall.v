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
    input wire [    `CVH_RSP_SLOTS*`CVH_CORE_W-1:0] rsp_src,

    // Sender of the s_dat message in the intake, one-hot, and the entries
    // still waiting for it
    input  wire [`CVH_CORES-1:0] dat_src,
    output wire [   VICTIMS-1:0] dat_pending,

    // SnpRespData on s_dat, on its second beat, from a core still waited for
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

    // Refused s_rsp answers, registered
    output wire [                1:0] rsp_err_count,
    output wire [$clog2(VICTIMS)-1:0] rsp_err_vic
);

  localparam VIC_W = $clog2(VICTIMS);
  localparam LA_W = `CVH_LA_W;
  localparam CORES = `CVH_CORES;
  localparam CORE_W = `CVH_CORE_W;
  localparam SLOTS = `CVH_RSP_SLOTS;
  localparam [CORES-1:0] CORE_ONE = {{(CORES - 1) {1'b0}}, 1'b1};

  // ==========================================================================
  // Entry registers
  // ==========================================================================

  reg [      VICTIMS-1:0] recall_reg;
  reg [      VICTIMS-1:0] snp_req_reg;
  reg [      VICTIMS-1:0] dirty_reg;
  reg [VICTIMS*CORES-1:0] pending_reg;

  // ==========================================================================
  // Answers
  // ==========================================================================

  reg [SLOTS*CORES-1:0] rsp_src_bits;

  always @* begin : p_src
    integer j;
    for (j = 0; j < SLOTS; j = j + 1) begin
      rsp_src_bits[j*CORES+:CORES] = CORE_ONE << rsp_src[j*CORE_W+:CORE_W];
    end
  end

  // Entries waiting for the s_dat sender. Kept apart from the update below,
  // which takes the answer that this selects.
  reg [VICTIMS-1:0] dat_wait;

  always @* begin : p_dat_wait
    integer v;
    for (v = 0; v < VICTIMS; v = v + 1) begin
      dat_wait[v] = |(pending_reg[v*CORES+:CORES] & dat_src);
    end
  end

  // An answer clears the bit of its sender. A second answer from that core,
  // or one from a core that was never snooped, finds the bit clear and so
  // changes nothing.
  reg [      VICTIMS-1:0] finish_now;
  reg [      VICTIMS-1:0] recall_next;
  reg [      VICTIMS-1:0] snp_req_next;
  reg [      VICTIMS-1:0] dirty_next;
  reg [VICTIMS*CORES-1:0] pending_next;

  always @* begin : p_answer
    integer v;
    integer j;
    reg [CORES-1:0] pending;
    reg [CORES-1:0] answered;
    recall_next  = recall_reg;
    snp_req_next = snp_req_reg;
    dirty_next   = dirty_reg;
    pending_next = pending_reg;
    for (v = 0; v < VICTIMS; v = v + 1) begin
      pending = pending_reg[v*CORES+:CORES];

      // Up to two answers on s_rsp and one on s_dat
      answered = {CORES{drsp_valid && (drsp_vic == v[VIC_W-1:0])}} & dat_src;
      for (j = 0; j < SLOTS; j = j + 1) begin
        answered = answered | ({CORES{rsp_valid[j] && (rsp_vic[j*VIC_W+:VIC_W] == v[VIC_W-1:0])}}
                               & rsp_src_bits[j*CORES+:CORES]);
      end
      finish_now[v] = recall_reg[v] && !snp_req_reg[v] && (pending == {CORES{1'b0}});

      pending_next[v*CORES+:CORES] = pending & ~answered;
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
        recall_next[v]               = 1'b1;
        snp_req_next[v]              = |alloc_presence;
        dirty_next[v]                = 1'b0;
        pending_next[v*CORES+:CORES] = alloc_presence;
      end
    end
  end

  // ==========================================================================
  // Refused answers
  // ==========================================================================

  // A slot is refused when its sender's bit is clear, or when an answer ahead
  // of it in this cycle came from the same core to the same entry. The s_dat
  // answer goes first, then slot 0. The lookup feeds only the error report.
  reg [SLOTS-1:0] rsp_refused;

  always @* begin : p_refuse
    integer j;
    integer k;
    reg [VIC_W-1:0] vic;
    reg [CORES-1:0] src;
    reg [CORES-1:0] pending;
    for (j = 0; j < SLOTS; j = j + 1) begin
      vic            = rsp_vic[j*VIC_W+:VIC_W];
      src            = rsp_src_bits[j*CORES+:CORES];
      pending        = pending_reg[vic*CORES+:CORES];
      rsp_refused[j] = rsp_valid[j] && (~|(pending & src)
                       || (drsp_valid && (drsp_vic == vic) && |(dat_src & src)));
      for (k = 0; k < j; k = k + 1) begin
        if (rsp_valid[k] && (rsp_vic[k*VIC_W+:VIC_W] == vic)
            && (rsp_src[k*CORE_W+:CORE_W] == rsp_src[j*CORE_W+:CORE_W])) begin
          rsp_refused[j] = rsp_valid[j];
        end
      end
    end
  end

  reg [      1:0] refused_count;
  reg [VIC_W-1:0] refused_vic;

  always @* begin : p_refused_first
    integer j;
    refused_count = 2'd0;
    refused_vic   = {VIC_W{1'b0}};
    for (j = SLOTS - 1; j >= 0; j = j - 1) begin
      refused_count = refused_count + {1'b0, rsp_refused[j]};
      if (rsp_refused[j]) refused_vic = rsp_vic[j*VIC_W+:VIC_W];
    end
  end

  reg [      1:0] rsp_err_count_reg;
  reg [VIC_W-1:0] rsp_err_vic_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      recall_reg        <= {VICTIMS{1'b0}};
      snp_req_reg       <= {VICTIMS{1'b0}};
      dirty_reg         <= {VICTIMS{1'b0}};
      pending_reg       <= {(VICTIMS * CORES) {1'b0}};
      rsp_err_count_reg <= 2'd0;
    end else begin
      recall_reg        <= recall_next;
      snp_req_reg       <= snp_req_next;
      dirty_reg         <= dirty_next;
      pending_reg       <= pending_next;
      rsp_err_count_reg <= refused_count;
    end
  end

  // Read only with the count
  always @(posedge clk) begin
    rsp_err_vic_reg <= refused_vic;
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

  assign recalling     = recall_reg;
  assign finish        = finish_now;
  assign dirty         = dirty_reg;
  assign snp_req       = snp_req_reg;
  assign dat_pending   = dat_wait;
  assign rsp_err_count = rsp_err_count_reg;
  assign rsp_err_vic   = rsp_err_vic_reg;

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
