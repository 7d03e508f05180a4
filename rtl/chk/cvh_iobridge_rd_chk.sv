// ============================================================================
// cvh_iobridge_rd_chk.sv
// I/O bridge read path checks
// ============================================================================
`include "cvh_defs.vh"

module cvh_iobridge_rd_chk (
    input logic                           clk,
    input logic                           rst_n,
    input logic                           rt_fire,
    input logic                           rt_err,
    input logic                           order_empty,
    input logic                           order_pop,
    input logic [    `CVH_IO_TAG_W-1:0]   order_head,
    input logic [(1 << `CVH_IO_TAG_W)-1:0] done0_reg,
    input logic [(1 << `CVH_IO_TAG_W)-1:0] done1_reg,
    input logic                           cpl0_valid,
    input logic [    `CVH_IO_TAG_W-1:0]   cpl0_tag,
    input logic                           cpl1_valid,
    input logic [    `CVH_IO_TAG_W-1:0]   cpl1_tag,
    input logic                           pipe_valid_reg,
    input logic [                  1:0]   out_count
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  a_tag_for_beat :
  assert property (rt_fire && !rt_err |-> !order_empty)
  else $error("%m: read beat with no line operation in order");

  a_retire_complete :
  assert property (order_pop |-> done0_reg[order_head] && done1_reg[order_head])
  else $error("%m: tag %0d retired before both halves arrived", order_head);

  a_cpl0_once :
  assert property (cpl0_valid |-> !done0_reg[cpl0_tag])
  else $error("%m: second beat 0 for tag %0d", cpl0_tag);

  a_cpl1_once :
  assert property (cpl1_valid |-> !done1_reg[cpl1_tag])
  else $error("%m: second beat 1 for tag %0d", cpl1_tag);

  a_beat_order :
  assert property (cpl1_valid |-> done0_reg[cpl1_tag] || (cpl0_valid && cpl0_tag == cpl1_tag))
  else $error("%m: beat 1 of tag %0d before beat 0", cpl1_tag);

  a_out_room :
  assert property (pipe_valid_reg |-> out_count < 2'd2)
  else $error("%m: R output queue full when a beat leaves the RAM");

endmodule

bind cvh_iobridge_rd cvh_iobridge_rd_chk u_iobridge_rd_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .rt_fire       (rt_fire),
    .rt_err        (rt_err),
    .order_empty   (order_empty),
    .order_pop     (order_pop),
    .order_head    (order_head),
    .done0_reg     (done0_reg),
    .done1_reg     (done1_reg),
    .cpl0_valid    (cpl0_valid),
    .cpl0_tag      (cpl0_tag),
    .cpl1_valid    (cpl1_valid),
    .cpl1_tag      (cpl1_tag),
    .pipe_valid_reg(pipe_valid_reg),
    .out_count     (out_count)
);
