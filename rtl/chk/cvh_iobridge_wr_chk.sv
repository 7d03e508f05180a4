// ============================================================================
// cvh_iobridge_wr_chk.sv
// I/O bridge write path checks
// ============================================================================
`include "cvh_defs.vh"

module cvh_iobridge_wr_chk #(
    parameter BURSTS = 16
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic [        BURSTS-1:0] live_reg,
    input logic [        BURSTS-1:0] blocked_reg,
    input logic [        BURSTS-1:0] responded_reg,
    input logic [        BURSTS-1:0] err_reg,
    input logic [$clog2(BURSTS)-1:0] wait_reg          [BURSTS],
    input logic [               6:0] out_reg           [BURSTS],
    input logic                      b_valid_reg,
    input logic [$clog2(BURSTS)-1:0] b_entry_reg,
    input logic                      order_empty,
    input logic [$clog2(BURSTS)-1:0] head,
    input logic                      wr_op_valid,
    input logic                      wr_cpl_valid,
    input logic [$clog2(BURSTS)-1:0] wr_cpl_burst,
    input logic                      unblock_valid_reg,
    input logic [$clog2(BURSTS)-1:0] unblock_burst_reg
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  a_head_live :
  assert property (!order_empty |-> live_reg[head])
  else $error("%m: W head names free burst %0d", head);

  a_op_counted :
  assert property (wr_op_valid |-> !err_reg[head])
  else $error("%m: line operation from an error burst");

  a_cpl_outstanding :
  assert property (wr_cpl_valid |-> live_reg[wr_cpl_burst] && (out_reg[wr_cpl_burst] != '0))
  else $error("%m: write completion for burst %0d with nothing outstanding", wr_cpl_burst);

  a_b_live :
  assert property (b_valid_reg |-> live_reg[b_entry_reg] && responded_reg[b_entry_reg] &&
                   !blocked_reg[b_entry_reg] && (out_reg[b_entry_reg] == '0))
  else $error("%m: BRESP for burst %0d that is not complete", b_entry_reg);

  a_unblock_live :
  assert property (unblock_valid_reg |-> live_reg[unblock_burst_reg] && !blocked_reg[unblock_burst_reg])
  else $error("%m: release of burst %0d that is not waiting", unblock_burst_reg);

  // A waiting burst's predecessor is live and of no use to anyone else
  genvar e;
  generate
    for (e = 0; e < BURSTS; e = e + 1) begin : g_burst
      a_wait_on_live :
      assert property (live_reg[e] && blocked_reg[e] |-> live_reg[wait_reg[e]] &&
                       (wait_reg[e] != e))
      else $error("%m: burst %0d waits on a free burst", e);
    end
  endgenerate

endmodule

bind cvh_iobridge_wr cvh_iobridge_wr_chk #(
    .BURSTS(BURSTS)
) u_iobridge_wr_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .live_reg         (live_reg),
    .blocked_reg      (blocked_reg),
    .responded_reg    (responded_reg),
    .err_reg          (err_reg),
    .wait_reg         (wait_reg),
    .out_reg          (out_reg),
    .b_valid_reg      (b_valid_reg),
    .b_entry_reg      (b_entry_reg),
    .order_empty      (order_empty),
    .head             (head),
    .wr_op_valid      (wr_op_valid),
    .wr_cpl_valid     (wr_cpl_valid),
    .wr_cpl_burst     (wr_cpl_burst),
    .unblock_valid_reg(unblock_valid_reg),
    .unblock_burst_reg(unblock_burst_reg)
);
