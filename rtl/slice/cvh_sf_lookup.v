// ============================================================================
// cvh_sf_lookup.v
// Snoop-filter tag compare and way choice
// ============================================================================
`include "cvh_defs.vh"

module cvh_sf_lookup #(
    parameter TAG_W = 26
) (
    input  wire [12*(`CVH_CORE_W+`CVH_CORES+`CVH_STATE_W+TAG_W)-1:0] row,
    input  wire [                                         TAG_W-1:0] tag,
    input  wire [                                   `CVH_CORE_W-1:0] src,
    input  wire [                                              11:0] busy,
    input  wire [                                              11:0] start_mask,
    output wire                                                      hit,
    output wire [                                               3:0] way,
    output wire                                                      alloc_ok,
    output wire                                                      victim_ok,
    output reg  [                                  `CVH_STATE_W-1:0] hit_state,
    output reg  [                                    `CVH_CORES-1:0] hit_presence,
    output reg  [                                   `CVH_CORE_W-1:0] hit_fwd,
    output wire                                                      r_in_p,
    output wire                                                      pr_empty,
    output wire [                                    `CVH_CORES-1:0] lowest_bit,
    output reg  [                                   `CVH_CORE_W-1:0] lowest_idx,
    output wire                                                      fwd_other
);

  localparam WAYS = 12;
  localparam WAY_W = 4;
  localparam CORES = `CVH_CORES;
  localparam STATE_W = `CVH_STATE_W;
  localparam CORE_W = `CVH_CORE_W;
  localparam ENTRY_W = CORE_W + CORES + STATE_W + TAG_W;

  // Entry fields
  localparam TAG_LSB = 0;
  localparam STATE_LSB = TAG_W;
  localparam PRES_LSB = TAG_W + STATE_W;
  localparam FWD_LSB = TAG_W + STATE_W + CORES;

  wire [CORES-1:0] src_bit = {{(CORES - 1) {1'b0}}, 1'b1} << src;

  // ==========================================================================
  // Per-way compare
  // ==========================================================================

  wire [ WAYS-1:0] match;
  wire [ WAYS-1:0] free;
  wire [ WAYS-1:0] spare_shared;
  wire [ WAYS-1:0] spare_owned;
  wire [ WAYS-1:0] way_r_in_p;
  wire [ WAYS-1:0] way_pr_empty;

  genvar w;
  generate
    for (w = 0; w < WAYS; w = w + 1) begin : g_way
      wire [  TAG_W-1:0] entry_tag = row[w*ENTRY_W+TAG_LSB+:TAG_W];
      wire [STATE_W-1:0] entry_state = row[w*ENTRY_W+STATE_LSB+:STATE_W];
      wire [  CORES-1:0] entry_presence = row[w*ENTRY_W+PRES_LSB+:CORES];
      wire               entry_valid = (entry_state != `CVH_SF_I);

      assign match[w]        = entry_valid && (entry_tag == tag);
      assign free[w]         = !entry_valid && !busy[w];
      assign spare_shared[w] = (entry_state == `CVH_SF_S) && !busy[w];
      assign spare_owned[w]  = (entry_state == `CVH_SF_O || entry_state == `CVH_SF_U) && !busy[w];
      assign way_r_in_p[w]   = |(entry_presence & src_bit);
      assign way_pr_empty[w] = !(|(entry_presence & ~src_bit));
    end
  endgenerate

  // ==========================================================================
  // Hit entry
  // ==========================================================================

  integer i;
  always @* begin
    hit_state    = {STATE_W{1'b0}};
    hit_presence = {CORES{1'b0}};
    hit_fwd      = {CORE_W{1'b0}};
    for (i = 0; i < WAYS; i = i + 1) begin
      hit_state    = hit_state | ({STATE_W{match[i]}} & row[i*ENTRY_W+STATE_LSB+:STATE_W]);
      hit_presence = hit_presence | ({CORES{match[i]}} & row[i*ENTRY_W+PRES_LSB+:CORES]);
      hit_fwd      = hit_fwd | ({CORE_W{match[i]}} & row[i*ENTRY_W+FWD_LSB+:CORE_W]);
    end
  end

  assign hit      = |match;
  assign r_in_p   = |(match & way_r_in_p);
  assign pr_empty = |(match & way_pr_empty);

  // ==========================================================================
  // Holders of the hit entry
  // ==========================================================================

  wire [CORES-1:0] one = {{(CORES - 1) {1'b0}}, 1'b1};
  wire [CORES-1:0] others = hit_presence & ~src_bit;

  // Lowest core of P - R, by a prefix OR of the holders below each bit
  reg [CORES-1:0] others_below;
  integer step;
  always @* begin
    others_below = others << 1;
    for (step = 0; step < CORE_W; step = step + 1) begin
      others_below = others_below | (others_below << (1 << step));
    end
  end

  assign lowest_bit = others & ~others_below;

  integer c;
  always @* begin
    lowest_idx = {CORE_W{1'b0}};
    for (c = 0; c < CORES; c = c + 1) begin
      lowest_idx = lowest_idx | ({CORE_W{lowest_bit[c]}} & c[CORE_W-1:0]);
    end
  end

  // F is a holder other than the requester
  assign fwd_other = (hit_state == `CVH_SF_O) && |(others & (one << hit_fwd));

  // ==========================================================================
  // Way choice
  // ==========================================================================

  // Lowest set bit, by a prefix OR of the bits below each one
  function [WAYS-1:0] lowest;
    input [WAYS-1:0] vector;
    reg [WAYS-1:0] below;
    integer level;
    begin
      below = vector << 1;
      for (level = 0; level < WAY_W; level = level + 1) begin
        below = below | (below << (1 << level));
      end
      lowest = vector & ~below;
    end
  endfunction

  // Victim among the valid ways that no tracker holds. S goes before O and U.
  // Within the group the search starts at the way marked by start_mask and
  // wraps, so the choice follows the pseudo-random start.
  wire    [ WAYS-1:0] spare = (|spare_shared) ? spare_shared : spare_owned;
  wire    [ WAYS-1:0] spare_upper = spare & start_mask;
  wire    [ WAYS-1:0] victim = (|spare_upper) ? lowest(spare_upper) : lowest(spare);

  wire    [ WAYS-1:0] pick = hit ? match : (|free) ? lowest(free) : victim;

  reg     [WAY_W-1:0] pick_idx;
  integer             j;
  always @* begin
    pick_idx = {WAY_W{1'b0}};
    for (j = 0; j < WAYS; j = j + 1) begin
      pick_idx = pick_idx | ({WAY_W{pick[j]}} & j[WAY_W-1:0]);
    end
  end

  assign alloc_ok  = |free;
  assign victim_ok = |spare;
  assign way       = pick_idx;

endmodule
