// ============================================================================
// cvh_tracker_entry.v
// Tracker entry state, hazard chain and waits
// ============================================================================
`include "cvh_defs.vh"

module cvh_tracker_entry #(
    parameter TRACKERS  = 64,
    parameter VICTIMS   = 64,
    parameter SF_SETS   = 8192,
    parameter ACKS      = 16,
    parameter LINE_BUFS = 64
) (
    input wire clk,
    input wire rst_n,

    // Allocation and hazard compare
    input  wire                          alloc_valid,
    input  wire [  $clog2(TRACKERS)-1:0] alloc_trk,
    input  wire [         `CVH_LA_W-1:0] alloc_la,
    input  wire                          alloc_resv,
    input  wire [TRACKERS*`CVH_LA_W-1:0] la,
    input  wire                          rc_alloc_hit,
    input  wire [((VICTIMS > 1) ? $clog2(VICTIMS) : 1)-1:0] rc_alloc_vic,
    input  wire                          ack_line_hit,
    input  wire [((ACKS > 1) ? $clog2(ACKS) : 1)-1:0] ack_line_idx,
    input  wire                          lb_line_hit,
    input  wire [((LINE_BUFS > 1) ? $clog2(LINE_BUFS) : 1)-1:0] lb_line_idx,
    output wire                          alloc_lookup,

    // Release
    input wire                         rel_valid,
    input wire [ $clog2(TRACKERS)-1:0] rel_trk,
    input wire [         TRACKERS-1:0] rel_mask,
    input wire                         rel_hold,
    input wire [  $clog2(SF_SETS)-1:0] rel_set,
    input wire                         rel_ack,
    input wire [((ACKS > 1) ? $clog2(ACKS) : 1)-1:0] rel_ack_idx,
    input wire                         rel_lb,
    input wire [((LINE_BUFS > 1) ? $clog2(LINE_BUFS) : 1)-1:0] rel_lb_idx,

    // Lookup offers
    input wire                                               new_valid,
    input wire                                               new_ready,
    input wire [                       $clog2(TRACKERS)-1:0] new_trk,
    input wire                                               rep_load,
    input wire [((TRACKERS > 1) ? $clog2(TRACKERS) : 1)-1:0] rep_idx,

    // Lookup result
    input wire                        res_valid,
    input wire [$clog2(TRACKERS)-1:0] res_trk,
    input wire                        res_wait_way,
    input wire                        res_wait_free,
    input wire                        res_wait_recall,
    input wire [((VICTIMS > 1) ? $clog2(VICTIMS) : 1)-1:0] res_wait_vic,
    input wire                        res_wait_park,
    input wire                        res_hold_way,
    input wire [ $clog2(SF_SETS)-1:0] res_set,
    input wire [                 3:0] res_way,

    // Wake-ups
    input wire                                      rcv_wake,
    input wire                                      rc_entry_ok,
    input wire [                       VICTIMS-1:0] vic_recalling,
    input wire [                          ACKS-1:0] ack_entry_valid,
    input wire                                      ack_set_held,
    input wire [                `CVH_RSP_SLOTS-1:0] ack_free_hold,
    input wire [`CVH_RSP_SLOTS*$clog2(SF_SETS)-1:0] ack_free_set,
    input wire [                     LINE_BUFS-1:0] lb_held,
    input wire                                      lb_set_held,
    input wire                                      lb_free_hold,
    input wire [               $clog2(SF_SETS)-1:0] lb_free_set,

    // Busy-way query
    input  wire [ $clog2(SF_SETS)-1:0] bw_set,
    input  wire [$clog2(TRACKERS)-1:0] bw_trk,
    input  wire [                11:0] ack_bw_ways,
    input  wire [                11:0] lb_bw_ways,
    output wire [                11:0] bw_ways,
    output wire                        bw_full,

    // Entry state
    output wire [                TRACKERS-1:0] valid,
    output wire [                TRACKERS-1:0] live,
    output wire [                TRACKERS-1:0] pend,
    output wire [                TRACKERS-1:0] hold,
    output wire [TRACKERS*$clog2(SF_SETS)-1:0] set,
    output wire [              TRACKERS*4-1:0] way,
    output wire [                TRACKERS-1:0] retry,
    output wire [                TRACKERS-1:0] looked
);

  localparam TRK_W = $clog2(TRACKERS);
  localparam VIC_W = (VICTIMS > 1) ? $clog2(VICTIMS) : 1;
  localparam LA_W = `CVH_LA_W;
  localparam SET_W = $clog2(SF_SETS);
  localparam WAY_W = 4;
  localparam WAYS = 12;
  localparam ACK_W = (ACKS > 1) ? $clog2(ACKS) : 1;
  localparam LB_W = (LINE_BUFS > 1) ? $clog2(LINE_BUFS) : 1;
  localparam SLOTS = `CVH_RSP_SLOTS;

  // ==========================================================================
  // Entry registers
  // ==========================================================================

  reg [      TRACKERS-1:0] valid_reg;
  reg [      TRACKERS-1:0] chain_reg;
  reg [      TRACKERS-1:0] tail_reg;
  reg [      TRACKERS-1:0] pend_reg;
  reg [      TRACKERS-1:0] wway_reg;
  reg [      TRACKERS-1:0] wfree_reg;
  reg [      TRACKERS-1:0] wvic_reg;
  reg [      TRACKERS-1:0] hold_reg;
  reg [      TRACKERS-1:0] wack_reg;
  reg [      TRACKERS-1:0] wlb_reg;

  reg [TRACKERS*TRK_W-1:0] pred_reg;
  reg [TRACKERS*VIC_W-1:0] wvic_idx_reg;
  reg [TRACKERS*SET_W-1:0] set_reg;
  reg [TRACKERS*WAY_W-1:0] way_reg;
  reg [TRACKERS*ACK_W-1:0] wack_idx_reg;
  reg [ TRACKERS*LB_W-1:0] wlb_idx_reg;

  assign live  = valid_reg & ~rel_mask;
  assign valid = valid_reg;
  assign pend  = pend_reg;
  assign hold  = hold_reg;
  assign set   = set_reg;
  assign way   = way_reg;

  // ==========================================================================
  // Hazard compare
  // ==========================================================================

  // Only the youngest entry of a line carries the tail bit, so at most one
  // entry matches.
  reg [TRACKERS-1:0] cam_match;
  reg [   TRK_W-1:0] cam_idx;

  always @* begin : p_hazard
    integer t;
    cam_idx = {TRK_W{1'b0}};
    for (t = 0; t < TRACKERS; t = t + 1) begin
      cam_match[t] = live[t] && tail_reg[t] && (la[t*LA_W+:LA_W] == alloc_la);
      if (cam_match[t]) begin
        cam_idx = cam_idx | t[TRK_W-1:0];
      end
    end
  end

  wire cam_hit = |cam_match;

  // Released entries still waiting for CompAck, and line buffers finishing
  // the transaction of a released entry, keep their line
  wire ack_line_wait = !cam_hit && ack_line_hit;
  wire lb_line_wait = !cam_hit && !ack_line_hit && lb_line_hit;

  assign alloc_lookup = !cam_hit && !ack_line_hit && !lb_line_hit && !rc_alloc_hit;

  // ==========================================================================
  // Parked, retried and looked-up entries
  // ==========================================================================

  // park_reg: lookup parked on a set in recovery. looked_reg: lookup done.
  // resv_reg: request used a reservation. hwait_reg: such a request waits
  // for a way of its set, which makes other allocating misses there retry.
  reg  [TRACKERS-1:0] park_reg;
  reg  [TRACKERS-1:0] retry_reg;
  reg  [TRACKERS-1:0] looked_reg;
  reg  [TRACKERS-1:0] resv_reg;
  reg  [TRACKERS-1:0] hwait_reg;

  wire [TRACKERS-1:0] res_mask = {{(TRACKERS - 1) {1'b0}}, res_valid} << res_trk;
  wire [TRACKERS-1:0] alloc_mask = {{(TRACKERS - 1) {1'b0}}, alloc_valid} << alloc_trk;
  wire                res_other_wait = res_wait_park || res_wait_recall || res_wait_free;
  wire                res_full = res_wait_way && !res_other_wait;
  wire                res_done = !res_wait_way && !res_other_wait;
  wire                res_resv = resv_reg[res_trk];

  always @(posedge clk) begin
    if (!rst_n) begin
      park_reg   <= {TRACKERS{1'b0}};
      retry_reg  <= {TRACKERS{1'b0}};
      looked_reg <= {TRACKERS{1'b0}};
      resv_reg   <= {TRACKERS{1'b0}};
      hwait_reg  <= {TRACKERS{1'b0}};
    end else begin
      park_reg <= ((park_reg & {TRACKERS{!rcv_wake}})
                   | (res_mask & {TRACKERS{res_wait_park && !rcv_wake}})) & ~alloc_mask;
      retry_reg <= (retry_reg | (res_mask & {TRACKERS{res_full && !res_resv}})) & ~rel_mask
                   & ~alloc_mask;
      looked_reg <= (looked_reg | (res_mask & {TRACKERS{res_done}})) & ~alloc_mask;
      resv_reg <= (resv_reg & ~alloc_mask) | (alloc_mask & {TRACKERS{alloc_resv}});
      hwait_reg <= ((hwait_reg & ~res_mask) | (res_mask & {TRACKERS{res_full && res_resv}}))
                   & ~rel_mask & ~alloc_mask;
    end
  end

  assign retry  = retry_reg;
  assign looked = valid_reg & looked_reg;

  // Reservation holder waiting on the queried set, for a pass without one
  reg bw_holder;

  always @* begin : p_bw_holder
    integer t;
    bw_holder = 1'b0;
    for (t = 0; t < TRACKERS; t = t + 1) begin
      if (valid_reg[t] && hwait_reg[t] && (set_reg[t*SET_W+:SET_W] == bw_set)) begin
        bw_holder = 1'b1;
      end
    end
  end

  reg bw_full_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      bw_full_reg <= 1'b0;
    end else begin
      bw_full_reg <= bw_holder && !resv_reg[bw_trk];
    end
  end

  assign bw_full = bw_full_reg;

  // ==========================================================================
  // Entry control
  // ==========================================================================

  reg  [TRACKERS-1:0] valid_next;
  reg  [TRACKERS-1:0] chain_next;
  reg  [TRACKERS-1:0] tail_next;
  reg  [TRACKERS-1:0] pend_next;
  reg  [TRACKERS-1:0] wway_next;
  reg  [TRACKERS-1:0] wfree_next;
  reg  [TRACKERS-1:0] wvic_next;
  reg  [TRACKERS-1:0] hold_next;
  reg  [TRACKERS-1:0] wack_next;
  reg  [TRACKERS-1:0] wlb_next;

  wire                rel_frees_way = rel_valid && rel_hold && !rel_ack && !rel_lb;

  // Live holders of the result's set
  reg                 res_set_held;

  always @* begin : p_res_set_held
    integer t;
    res_set_held = ack_set_held || lb_set_held;
    for (t = 0; t < TRACKERS; t = t + 1) begin
      if (live[t] && hold_reg[t] && (set_reg[t*SET_W+:SET_W] == res_set)) begin
        res_set_held = 1'b1;
      end
    end
  end

  always @* begin : p_entry_next
    integer t;
    integer j;
    reg     way_freed;
    valid_next = valid_reg;
    chain_next = chain_reg;
    tail_next  = tail_reg;
    pend_next  = pend_reg;
    wway_next  = wway_reg;
    wfree_next = wfree_reg;
    wvic_next  = wvic_reg;
    hold_next  = hold_reg;
    wack_next  = wack_reg;
    wlb_next   = wlb_reg;

    // Release
    if (rel_valid) begin
      valid_next[rel_trk] = 1'b0;
      tail_next[rel_trk]  = 1'b0;
      hold_next[rel_trk]  = 1'b0;
    end

    // Wake the successor and the waiters on a freed way. A predecessor that
    // moved to the CompAck table or handed off to its line buffer passes its
    // line on to the table entry or the buffer.
    for (t = 0; t < TRACKERS; t = t + 1) begin
      if (chain_reg[t] && rel_valid && (pred_reg[t*TRK_W+:TRK_W] == rel_trk)) begin
        chain_next[t] = 1'b0;
        pend_next[t]  = !rel_ack && !rel_lb;
        wack_next[t]  = rel_ack;
        wlb_next[t]   = rel_lb;
      end
      way_freed = (rel_frees_way && (set_reg[t*SET_W+:SET_W] == rel_set))
                  || (lb_free_hold && (set_reg[t*SET_W+:SET_W] == lb_free_set));
      for (j = 0; j < SLOTS; j = j + 1) begin
        if (ack_free_hold[j] && (set_reg[t*SET_W+:SET_W] == ack_free_set[j*SET_W+:SET_W])) begin
          way_freed = 1'b1;
        end
      end
      if (wway_reg[t] && way_freed) begin
        wway_next[t] = 1'b0;
        pend_next[t] = 1'b1;
      end
    end

    // CompAck table and line buffer waits are levels on the entry valid bits
    for (t = 0; t < TRACKERS; t = t + 1) begin
      if (wack_reg[t] && !ack_entry_valid[wack_idx_reg[t*ACK_W+:ACK_W]]) begin
        wack_next[t] = 1'b0;
        pend_next[t] = 1'b1;
      end
      if (wlb_reg[t] && !lb_held[wlb_idx_reg[t*LB_W+:LB_W]]) begin
        wlb_next[t]  = 1'b0;
        pend_next[t] = 1'b1;
      end
    end

    // Victim waits are levels, so a wait that starts after its event ends at
    // once and no wake-up is lost.
    for (t = 0; t < TRACKERS; t = t + 1) begin
      if (wfree_reg[t] && rc_entry_ok) begin
        wfree_next[t] = 1'b0;
        pend_next[t]  = 1'b1;
      end
      if (wvic_reg[t] && !vic_recalling[wvic_idx_reg[t*VIC_W+:VIC_W]]) begin
        wvic_next[t] = 1'b0;
        pend_next[t] = 1'b1;
      end
    end

    // Parked lookups go again once their set is released
    pend_next = pend_next | (park_reg & {TRACKERS{rcv_wake}});

    // Lookup offers
    if (new_valid && !new_ready) begin
      pend_next[new_trk] = 1'b1;
    end
    if (rep_load) begin
      pend_next[rep_idx] = 1'b0;
    end

    // Lookup result. A holder of the set may have released between the busy
    // query in P1 and this result, so the wait starts only while some other
    // live entry still holds a way of the set; otherwise the request replays.
    if (res_valid) begin
      if (res_wait_park) begin
        pend_next[res_trk] = rcv_wake;
      end else if (res_wait_recall) begin
        wvic_next[res_trk] = 1'b1;
      end else if (res_wait_free) begin
        wfree_next[res_trk] = 1'b1;
      end else if (res_wait_way) begin
        if (!resv_reg[res_trk]) begin
          pend_next[res_trk] = 1'b0;
        end else if (!res_set_held) begin
          pend_next[res_trk] = 1'b1;
        end else begin
          wway_next[res_trk] = 1'b1;
        end
      end else begin
        hold_next[res_trk] = res_hold_way;
      end
    end

    // Allocation
    if (alloc_valid) begin
      valid_next[alloc_trk] = 1'b1;
      chain_next[alloc_trk] = cam_hit;
      tail_next[alloc_trk]  = 1'b1;
      pend_next[alloc_trk]  = 1'b0;
      wway_next[alloc_trk]  = 1'b0;
      wfree_next[alloc_trk] = 1'b0;
      wvic_next[alloc_trk]  = !cam_hit && !ack_line_hit && !lb_line_hit && rc_alloc_hit;
      hold_next[alloc_trk]  = 1'b0;
      wack_next[alloc_trk]  = ack_line_wait;
      wlb_next[alloc_trk]   = lb_line_wait;
      tail_next             = tail_next & ~cam_match;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= {TRACKERS{1'b0}};
      chain_reg <= {TRACKERS{1'b0}};
      pend_reg  <= {TRACKERS{1'b0}};
      wway_reg  <= {TRACKERS{1'b0}};
      wfree_reg <= {TRACKERS{1'b0}};
      wvic_reg  <= {TRACKERS{1'b0}};
      wack_reg  <= {TRACKERS{1'b0}};
      wlb_reg   <= {TRACKERS{1'b0}};
    end else begin
      valid_reg <= valid_next;
      chain_reg <= chain_next;
      pend_reg  <= pend_next;
      wway_reg  <= wway_next;
      wfree_reg <= wfree_next;
      wvic_reg  <= wvic_next;
      wack_reg  <= wack_next;
      wlb_reg   <= wlb_next;
    end
  end

  // The tail and hold bits are read only with the entry's valid bit
  always @(posedge clk) begin
    tail_reg <= tail_next;
    hold_reg <= hold_next;
  end

  // Entry fields
  integer e;

  always @(posedge clk) begin
    for (e = 0; e < TRACKERS; e = e + 1) begin
      if (alloc_valid && (alloc_trk == e[TRK_W-1:0])) begin
        pred_reg[e*TRK_W+:TRK_W]     <= cam_idx;
        wvic_idx_reg[e*VIC_W+:VIC_W] <= rc_alloc_vic;
        wack_idx_reg[e*ACK_W+:ACK_W] <= ack_line_idx;
        wlb_idx_reg[e*LB_W+:LB_W]    <= lb_line_idx;
      end
      if (rel_valid && rel_ack && chain_reg[e] && (pred_reg[e*TRK_W+:TRK_W] == rel_trk)) begin
        wack_idx_reg[e*ACK_W+:ACK_W] <= rel_ack_idx;
      end
      if (rel_valid && rel_lb && chain_reg[e] && (pred_reg[e*TRK_W+:TRK_W] == rel_trk)) begin
        wlb_idx_reg[e*LB_W+:LB_W] <= rel_lb_idx;
      end
      if (res_valid && (res_trk == e[TRK_W-1:0])) begin
        set_reg[e*SET_W+:SET_W]      <= res_set;
        way_reg[e*WAY_W+:WAY_W]      <= res_way;
        wvic_idx_reg[e*VIC_W+:VIC_W] <= res_wait_vic;
      end
    end
  end

  // ==========================================================================
  // Busy-way query
  // ==========================================================================

  reg [WAYS-1:0] bw_hit;
  reg [WAYS-1:0] bw_ways_reg;

  always @* begin : p_busy_ways
    integer t;
    bw_hit = {WAYS{1'b0}};
    for (t = 0; t < TRACKERS; t = t + 1) begin
      if (valid_reg[t] && hold_reg[t] && (set_reg[t*SET_W+:SET_W] == bw_set)) begin
        bw_hit = bw_hit | ({{(WAYS - 1) {1'b0}}, 1'b1} << way_reg[t*WAY_W+:WAY_W]);
      end
    end
    bw_hit = bw_hit | ack_bw_ways | lb_bw_ways;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      bw_ways_reg <= {WAYS{1'b0}};
    end else begin
      bw_ways_reg <= bw_hit;
    end
  end

  assign bw_ways = bw_ways_reg;

endmodule
