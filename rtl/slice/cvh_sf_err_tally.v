// ============================================================================
// cvh_sf_err_tally.v
// Count of flagged entries and the first of them
// ============================================================================

module cvh_sf_err_tally #(
    parameter ENTRIES = 12,
    parameter SYN_W   = 8
) (
    input  wire [          ENTRIES-1:0] flags,
    input  wire [    ENTRIES*SYN_W-1:0] syndromes,
    output reg  [$clog2(ENTRIES+1)-1:0] count,
    output reg  [  $clog2(ENTRIES)-1:0] first,
    output reg  [            SYN_W-1:0] first_syndrome
);

  localparam CNT_W = $clog2(ENTRIES + 1);
  localparam IDX_W = $clog2(ENTRIES);

  // Count
  integer c;
  always @* begin
    count = {CNT_W{1'b0}};
    for (c = 0; c < ENTRIES; c = c + 1) begin
      count = count + {{(CNT_W - 1) {1'b0}}, flags[c]};
    end
  end

  // Lowest flagged entry, by a prefix OR of the flags below each one
  reg     [ENTRIES-1:0] below;
  reg     [ENTRIES-1:0] lowest;
  integer               level;
  integer               e;
  always @* begin
    below = flags << 1;
    for (level = 0; level < IDX_W; level = level + 1) begin
      below = below | (below << (1 << level));
    end
    lowest         = flags & ~below;
    first          = {IDX_W{1'b0}};
    first_syndrome = {SYN_W{1'b0}};
    for (e = 0; e < ENTRIES; e = e + 1) begin
      first          = first | ({IDX_W{lowest[e]}} & e[IDX_W-1:0]);
      first_syndrome = first_syndrome | ({SYN_W{lowest[e]}} & syndromes[e*SYN_W+:SYN_W]);
    end
  end

endmodule
