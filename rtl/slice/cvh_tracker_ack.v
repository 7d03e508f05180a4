// ============================================================================
// cvh_tracker_ack.v
// Line hazards of released trackers awaiting CompAck
// ============================================================================
`include "cvh_defs.vh"

module cvh_tracker_ack #(
    parameter TRACKERS = 64,
    parameter ACKS     = 16,
    parameter SF_SETS  = 8192
) (
    input wire clk,
    input wire rst_n,

    // Entry write from a release
    input  wire                        wr_valid,
    input  wire [$clog2(TRACKERS)-1:0] wr_trk,
    input  wire [     `CVH_CORE_W-1:0] wr_src,
    input  wire [       `CVH_LA_W-1:0] wr_la,
    input  wire                        wr_hold,
    input  wire [ $clog2(SF_SETS)-1:0] wr_set,
    input  wire [                 3:0] wr_way,
    output wire                        room,
    output wire [((ACKS > 1) ? $clog2(ACKS) : 1)-1:0] wr_idx,

    // CompAck intake, per s_rsp slot
    input  wire [                 `CVH_RSP_SLOTS-1:0] ack_valid,
    input  wire [`CVH_RSP_SLOTS*$clog2(TRACKERS)-1:0] ack_trk,
    input  wire [     `CVH_RSP_SLOTS*`CVH_CORE_W-1:0] ack_src,
    output wire [                 `CVH_RSP_SLOTS-1:0] ack_taken,
    output wire [                       TRACKERS-1:0] trk_acking,

    // Allocation compare
    input  wire [  `CVH_LA_W-1:0] alloc_la,
    output reg                    line_hit,
    output reg [((ACKS > 1) ? $clog2(ACKS) : 1)-1:0] line_idx,

    // Way holds
    input  wire [$clog2(SF_SETS)-1:0] bw_set,
    output reg  [               11:0] bw_ways,
    input  wire [$clog2(SF_SETS)-1:0] res_set,
    output reg                        res_set_held,
    output wire [ `CVH_RSP_SLOTS-1:0] free_hold,
    output wire [`CVH_RSP_SLOTS*$clog2(SF_SETS)-1:0] free_set,

    output wire [ACKS-1:0] entry_valid,
    output wire [ACKS*`CVH_LA_W-1:0] entry_la
);

  localparam TRK_W = $clog2(TRACKERS);
  localparam CORE_W = `CVH_CORE_W;
  localparam LA_W = `CVH_LA_W;
  localparam SET_W = $clog2(SF_SETS);
  localparam IDX_W = (ACKS > 1) ? $clog2(ACKS) : 1;
  localparam SLOTS = `CVH_RSP_SLOTS;
  localparam WAYS = 12;

  // ==========================================================================
  // Entries
  // ==========================================================================

  reg [      ACKS-1:0] valid_reg;
  reg [      ACKS-1:0] hold_reg;
  reg [ ACKS*TRK_W-1:0] trk_reg;
  reg [ACKS*CORE_W-1:0] src_reg;
  reg [  ACKS*LA_W-1:0] la_reg;
  reg [ ACKS*SET_W-1:0] set_reg;
  reg [    ACKS*4-1:0] way_reg;

  // Lowest free entry
  reg [IDX_W-1:0] free_idx;
  reg             free_any;

  always @* begin : p_free
    integer k;
    free_idx = {IDX_W{1'b0}};
    free_any = 1'b0;
    for (k = ACKS - 1; k >= 0; k = k - 1) begin
      if (!valid_reg[k]) begin
        free_idx = k[IDX_W-1:0];
        free_any = 1'b1;
      end
    end
  end

  assign room   = free_any;
  assign wr_idx = free_idx;

  // A tracker has at most one entry here, and its next transaction sends
  // nothing that names it until that entry has freed, so a CompAck quoting
  // the tracker belongs to the entry when it comes from the requester.
  reg [TRACKERS-1:0] acking_reg;
  reg [SLOTS*ACKS-1:0] ack_match;

  always @* begin : p_ack_match
    integer j, k;
    for (j = 0; j < SLOTS; j = j + 1) begin
      for (k = 0; k < ACKS; k = k + 1) begin
        ack_match[j*ACKS+k] = ack_valid[j] && valid_reg[k]
                              && (trk_reg[k*TRK_W+:TRK_W] == ack_trk[j*TRK_W+:TRK_W])
                              && (src_reg[k*CORE_W+:CORE_W] == ack_src[j*CORE_W+:CORE_W]);
      end
    end
  end

  genvar s;
  generate
    for (s = 0; s < SLOTS; s = s + 1) begin : g_slot
      assign ack_taken[s] = |ack_match[s*ACKS+:ACKS];
    end
  endgenerate

  always @(posedge clk) begin : p_acking
    integer j;
    if (!rst_n) begin
      acking_reg <= {TRACKERS{1'b0}};
    end else begin
      for (j = 0; j < SLOTS; j = j + 1) begin
        if (ack_taken[j]) begin
          acking_reg[ack_trk[j*TRK_W+:TRK_W]] <= 1'b0;
        end
      end
      if (wr_valid) begin
        acking_reg[wr_trk] <= 1'b1;
      end
    end
  end

  assign trk_acking = acking_reg;

  reg [ACKS-1:0] ack_clear;

  always @* begin : p_ack_clear
    integer j;
    ack_clear = {ACKS{1'b0}};
    for (j = 0; j < SLOTS; j = j + 1) begin
      ack_clear = ack_clear | ack_match[j*ACKS+:ACKS];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= {ACKS{1'b0}};
    end else begin
      valid_reg <= (valid_reg & ~ack_clear)
                   | ({{(ACKS - 1) {1'b0}}, wr_valid} << free_idx);
    end
  end

  // Datapath fields, read only with the valid bit
  always @(posedge clk) begin
    if (wr_valid) begin
      hold_reg[free_idx]                <= wr_hold;
      trk_reg[free_idx*TRK_W+:TRK_W]    <= wr_trk;
      src_reg[free_idx*CORE_W+:CORE_W]  <= wr_src;
      la_reg[free_idx*LA_W+:LA_W]       <= wr_la;
      set_reg[free_idx*SET_W+:SET_W]    <= wr_set;
      way_reg[free_idx*4+:4]            <= wr_way;
    end
  end

  assign entry_valid = valid_reg;
  assign entry_la    = la_reg;

  // ==========================================================================
  // Freed ways, one per slot, a cycle after the CompAck
  // ==========================================================================

  reg [      SLOTS-1:0] free_hold_reg;
  reg [SLOTS*SET_W-1:0] free_set_reg;

  always @(posedge clk) begin : p_free_way
    integer j, k;
    for (j = 0; j < SLOTS; j = j + 1) begin
      if (!rst_n) begin
        free_hold_reg[j] <= 1'b0;
      end else begin
        free_hold_reg[j] <= 1'b0;
        for (k = 0; k < ACKS; k = k + 1) begin
          if (ack_match[j*ACKS+k] && hold_reg[k]) begin
            free_hold_reg[j] <= 1'b1;
          end
        end
      end
      for (k = 0; k < ACKS; k = k + 1) begin
        if (ack_match[j*ACKS+k]) begin
          free_set_reg[j*SET_W+:SET_W] <= set_reg[k*SET_W+:SET_W];
        end
      end
    end
  end

  assign free_hold = free_hold_reg;
  assign free_set  = free_set_reg;

  // ==========================================================================
  // Compares
  // ==========================================================================

  always @* begin : p_alloc_compare
    integer k;
    line_hit  = 1'b0;
    line_idx  = {IDX_W{1'b0}};
    for (k = 0; k < ACKS; k = k + 1) begin
      if (valid_reg[k] && (la_reg[k*LA_W+:LA_W] == alloc_la)) begin
        line_hit = 1'b1;
        line_idx = k[IDX_W-1:0];
      end
    end
  end

  always @* begin : p_ways
    integer k;
    bw_ways      = {WAYS{1'b0}};
    res_set_held = 1'b0;
    for (k = 0; k < ACKS; k = k + 1) begin
      if (valid_reg[k] && hold_reg[k] && (set_reg[k*SET_W+:SET_W] == bw_set)) begin
        bw_ways = bw_ways | ({{(WAYS - 1) {1'b0}}, 1'b1} << way_reg[k*4+:4]);
      end
      if (valid_reg[k] && hold_reg[k] && (set_reg[k*SET_W+:SET_W] == res_set)) begin
        res_set_held = 1'b1;
      end
    end
  end

endmodule
