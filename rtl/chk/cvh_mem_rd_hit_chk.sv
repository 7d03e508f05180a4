// ============================================================================
// cvh_mem_rd_hit_chk.sv
// Detached line buffer hit seen by the tracker
// ============================================================================
`include "cvh_defs.vh"

module cvh_mem_rd_hit_chk #(
    parameter LINE_BUFS = 64
) (
    input logic                                 clk,
    input logic                                 rst_n,
    input logic [                LINE_BUFS-1:0] lb_held,
    input logic [      LINE_BUFS*`CVH_LA_W-1:0] lb_la,
    input logic [                `CVH_LA_W-1:0] alloc_la,
    input logic                                 line_hit,
    input logic [        $clog2(LINE_BUFS)-1:0] line_idx
);

  localparam LA_W = `CVH_LA_W;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // ==========================================================================
  // Reference compare
  // ==========================================================================

  // Built from the held flags and lines that leave the unit, so a fault in
  // the unit's own compare shows as a mismatch
  logic [LINE_BUFS-1:0] match;

  always_comb begin
    for (int b = 0; b < LINE_BUFS; b++) begin
      match[b] = lb_held[b] && lb_la[b*LA_W+:LA_W] == alloc_la;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  a_lb_hit_any :
  assert property (line_hit == |match)
  else $error("%m: line buffer hit %0b for a line that %0d held buffers hold", line_hit,
                $countones(match));

  // The tracker waits on the highest buffer that holds the line
  a_lb_hit_idx :
  assert property (line_hit |-> (match >> line_idx) == 1)
  else $error("%m: line buffer hit names buffer %0d, matches %b", line_idx, match);

endmodule

bind cvh_mem_rd cvh_mem_rd_hit_chk #(
    .LINE_BUFS(LINE_BUFS)
) u_cvh_mem_rd_hit_chk (
    .clk     (clk),
    .rst_n   (rst_n),
    .lb_held (lb_held),
    .lb_la   (lb_la),
    .alloc_la(alloc_la),
    .line_hit(line_hit),
    .line_idx(line_idx)
);
