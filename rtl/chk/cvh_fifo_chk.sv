// ============================================================================
// cvh_fifo_chk.sv
// FIFO overflow and underflow checks
// ============================================================================
module cvh_fifo_chk #(
    parameter DEPTH = 4
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       push,
    input logic                       pop,
    input logic                       full,
    input logic                       empty,
    input logic [$clog2(DEPTH+1)-1:0] count
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n); a_no_overflow :
  assert property (push |-> !full)
  else $error("%m: push while full");

  a_no_underflow :
  assert property (pop |-> !empty)
  else $error("%m: pop while empty");

  a_count_range :
  assert property (int'(count) <= DEPTH)
  else $error("%m: count %0d above depth", count);

  a_flags :
  assert property ((full == (int'(count) == DEPTH)) && (empty == (count == '0)))
  else $error("%m: flags disagree with count");

endmodule

bind cvh_fifo cvh_fifo_chk #(
    .DEPTH(DEPTH)
) u_fifo_chk (
    .clk  (clk),
    .rst_n(rst_n),
    .push (push),
    .pop  (pop),
    .full (full),
    .empty(empty),
    .count(count)
);
