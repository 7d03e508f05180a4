// ============================================================================
// cvh_victim_recall_hit_chk.sv
// Recalling victim hit seen by the tracker
// ============================================================================
`include "cvh_defs.vh"

module cvh_victim_recall_hit_chk #(
    parameter VICTIMS = 64
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic [              VICTIMS-1:0] recalling,
    input logic [    VICTIMS*`CVH_LA_W-1:0] la,
    input logic [            `CVH_LA_W-1:0] trk_la,
    input logic                             alloc_hit,
    input logic [      $clog2(VICTIMS)-1:0] alloc_hit_vic
);

  localparam LA_W = `CVH_LA_W;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // ==========================================================================
  // Reference compare
  // ==========================================================================

  logic [VICTIMS-1:0] match;

  always_comb begin
    for (int v = 0; v < VICTIMS; v++) begin
      match[v] = recalling[v] && la[v*LA_W+:LA_W] == trk_la;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  a_recall_hit_any :
  assert property (alloc_hit == |match)
  else $error("%m: recall hit %0b for a line that %0d recalling entries hold", alloc_hit,
                $countones(match));

  // The unit ORs the indices of the matching entries, which names the entry
  // only while a single entry matches (a_alloc_one_match)
  a_recall_hit_vic :
  assert property (alloc_hit |-> match[alloc_hit_vic])
  else $error("%m: recall hit names entry %0d, matches %b", alloc_hit_vic, match);

endmodule

bind cvh_victim_recall cvh_victim_recall_hit_chk #(
    .VICTIMS(VICTIMS)
) u_cvh_victim_recall_hit_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .recalling    (recalling),
    .la           (la),
    .trk_la       (trk_la),
    .alloc_hit    (alloc_hit),
    .alloc_hit_vic(alloc_hit_vic)
);
