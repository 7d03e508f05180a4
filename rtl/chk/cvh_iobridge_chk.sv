// ============================================================================
// cvh_iobridge_chk.sv
// I/O bridge port and tag table checks
// ============================================================================
`include "cvh_defs.vh"

module cvh_iobridge_chk (
    input logic                                       clk,
    input logic                                       rst_n,
    input logic                                       init_done_all,
    input logic                                       s_axi_awready,
    input logic                                       s_axi_arready,
    input logic                                       s_axi_wready,
    input logic                                       s_axi_bvalid,
    input logic                                       s_axi_bready,
    input logic [                  `CVH_IO_ID_W-1:0]  s_axi_bid,
    input logic [                               1:0]  s_axi_bresp,
    input logic                                       s_axi_rvalid,
    input logic                                       s_axi_rready,
    input logic [                  `CVH_IO_ID_W-1:0]  s_axi_rid,
    input logic [                   `CVH_DATA_W-1:0]  s_axi_rdata,
    input logic [                               1:0]  s_axi_rresp,
    input logic                                       s_axi_rlast,
    input logic [                   `CVH_SLICES-1:0]  io_req_valid,
    input logic [                   `CVH_SLICES-1:0]  io_req_ready,
    input logic [                   `CVH_SLICES-1:0]  io_req_write,
    input logic [       `CVH_SLICES*`CVH_LA_W-1:0]    io_req_la,
    input logic [   `CVH_SLICES*`CVH_IO_TAG_W-1:0]    io_req_tag,
    input logic [`CVH_SLICES*`CVH_LINE_STRB_W-1:0]    io_req_strb,
    input logic [                   `CVH_SLICES-1:0]  io_cpl_valid,
    input logic [                   `CVH_SLICES-1:0]  io_cpl_ready,
    input logic [       (1 << `CVH_IO_TAG_W)-1:0]  busy_reg,
    input logic [       (1 << `CVH_IO_TAG_W)-1:0]  pending_reg,
    input logic [       (1 << `CVH_IO_TAG_W)-1:0]  write_reg,
    input logic                                       rd_op_valid,
    input logic [                 `CVH_IO_TAG_W-1:0]  rd_tag,
    input logic                                       wr_op_valid,
    input logic [                 `CVH_IO_TAG_W-1:0]  wr_tag,
    input logic                                       rd_retire_valid,
    input logic [                 `CVH_IO_TAG_W-1:0]  rd_retire_tag,
    input logic                                       iss_grant_valid,
    input logic [                 `CVH_IO_TAG_W-1:0]  iss_grant_idx,
    input logic                                       iss_valid_reg,
    input logic [                  `CVH_SLICE_W-1:0]  iss_slice_reg,
    input logic [                   `CVH_SLICES-1:0]  slot_valid_reg,
    input logic                                       cpl0_valid_reg,
    input logic                                       cpl0_write_reg,
    input logic [                 `CVH_IO_TAG_W-1:0]  cpl0_tag_reg,
    input logic                                       cpl1_valid_reg,
    input logic [                 `CVH_IO_TAG_W-1:0]  cpl1_tag_reg
);

  localparam SLICES = `CVH_SLICES;
  localparam TAG_W = `CVH_IO_TAG_W;
  localparam LA_W = `CVH_LA_W;
  localparam LSTRB_W = `CVH_LINE_STRB_W;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // ==========================================================================
  // s_axi
  // ==========================================================================

  a_closed_until_init :
  assert property (!init_done_all |-> !s_axi_awready && !s_axi_arready && !s_axi_wready)
  else $error("%m: s_axi ready before all slices have initialized");

  a_b_stable :
  assert property (s_axi_bvalid && !s_axi_bready |=> s_axi_bvalid && $stable({s_axi_bid, s_axi_bresp}))
  else $error("%m: B dropped or changed before bready");

  a_r_stable :
  assert property (s_axi_rvalid && !s_axi_rready |=> s_axi_rvalid && $stable(
      {s_axi_rid, s_axi_rdata, s_axi_rresp, s_axi_rlast}
  ))
  else $error("%m: R dropped or changed before rready");

  // Beats of one burst are not interleaved with another
  logic                    r_open;
  logic [`CVH_IO_ID_W-1:0] r_open_id;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      r_open <= 1'b0;
    end else if (s_axi_rvalid && s_axi_rready) begin
      r_open    <= !s_axi_rlast;
      r_open_id <= s_axi_rid;
    end
  end

  a_r_not_interleaved :
  assert property (s_axi_rvalid && r_open |-> s_axi_rid == r_open_id)
  else $error("%m: R beat of ID %h inside a burst of ID %h", s_axi_rid, r_open_id);

  // ==========================================================================
  // Slice ports
  // ==========================================================================

  genvar k;
  generate
    for (k = 0; k < SLICES; k = k + 1) begin : g_slice
      a_req_stable :
      assert property (io_req_valid[k] && !io_req_ready[k] |=> io_req_valid[k] && $stable(
          {io_req_write[k], io_req_la[k*LA_W+:LA_W], io_req_tag[k*TAG_W+:TAG_W]}
      ))
      else $error("%m: io_req of slice %0d dropped or changed before ready", k);

      a_req_strobes :
      assert property (io_req_valid[k] && io_req_write[k] |-> io_req_strb[k*LSTRB_W+:LSTRB_W] != '0)
      else $error("%m: write to slice %0d with all strobes clear", k);

      a_req_tag_busy :
      assert property (io_req_valid[k] |-> busy_reg[io_req_tag[k*TAG_W+:TAG_W]])
      else $error("%m: io_req of slice %0d names a free tag", k);

      a_cpl_ready_valid :
      assert property (io_cpl_ready[k] |-> io_cpl_valid[k])
      else $error("%m: completion ready of slice %0d without valid", k);
    end
  endgenerate

  a_slot_free_on_load :
  assert property (iss_valid_reg |-> !slot_valid_reg[iss_slice_reg])
  else $error("%m: slot of slice %0d loaded while occupied", iss_slice_reg);

  // ==========================================================================
  // Tag table
  // ==========================================================================

  a_rd_alloc_free :
  assert property (rd_op_valid |-> !busy_reg[rd_tag])
  else $error("%m: read takes busy tag %0d", rd_tag);

  a_wr_alloc_free :
  assert property (wr_op_valid |-> !busy_reg[wr_tag] && !(rd_op_valid && rd_tag == wr_tag))
  else $error("%m: write takes busy tag %0d", wr_tag);

  a_issue_pending :
  assert property (iss_grant_valid |-> busy_reg[iss_grant_idx] && pending_reg[iss_grant_idx])
  else $error("%m: issue of tag %0d that is not pending", iss_grant_idx);

  a_cpl0_issued :
  assert property (cpl0_valid_reg |-> busy_reg[cpl0_tag_reg] && !pending_reg[cpl0_tag_reg] &&
                   (write_reg[cpl0_tag_reg] == cpl0_write_reg))
  else $error("%m: completion of tag %0d that is not in flight as that kind", cpl0_tag_reg);

  a_cpl1_issued :
  assert property (cpl1_valid_reg |-> busy_reg[cpl1_tag_reg] && !pending_reg[cpl1_tag_reg] &&
                   !write_reg[cpl1_tag_reg])
  else $error("%m: second read beat of tag %0d that is not a read in flight", cpl1_tag_reg);

  a_retire_read :
  assert property (rd_retire_valid |-> busy_reg[rd_retire_tag] && !pending_reg[rd_retire_tag] &&
                   !write_reg[rd_retire_tag])
  else $error("%m: retire of tag %0d that is not an issued read", rd_retire_tag);

endmodule

bind cvh_iobridge cvh_iobridge_chk u_iobridge_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .init_done_all  (init_done_all),
    .s_axi_awready  (s_axi_awready),
    .s_axi_arready  (s_axi_arready),
    .s_axi_wready   (s_axi_wready),
    .s_axi_bvalid   (s_axi_bvalid),
    .s_axi_bready   (s_axi_bready),
    .s_axi_bid      (s_axi_bid),
    .s_axi_bresp    (s_axi_bresp),
    .s_axi_rvalid   (s_axi_rvalid),
    .s_axi_rready   (s_axi_rready),
    .s_axi_rid      (s_axi_rid),
    .s_axi_rdata    (s_axi_rdata),
    .s_axi_rresp    (s_axi_rresp),
    .s_axi_rlast    (s_axi_rlast),
    .io_req_valid   (io_req_valid),
    .io_req_ready   (io_req_ready),
    .io_req_write   (io_req_write),
    .io_req_la      (io_req_la),
    .io_req_tag     (io_req_tag),
    .io_req_strb    (io_req_strb),
    .io_cpl_valid   (io_cpl_valid),
    .io_cpl_ready   (io_cpl_ready),
    .busy_reg       (busy_reg),
    .pending_reg    (pending_reg),
    .write_reg      (write_reg),
    .rd_op_valid    (rd_op_valid),
    .rd_tag         (rd_tag),
    .wr_op_valid    (wr_op_valid),
    .wr_tag         (wr_tag),
    .rd_retire_valid(rd_retire_valid),
    .rd_retire_tag  (rd_retire_tag),
    .iss_grant_valid(iss_grant_valid),
    .iss_grant_idx  (iss_grant_idx),
    .iss_valid_reg  (iss_valid_reg),
    .iss_slice_reg  (iss_slice_reg),
    .slot_valid_reg (slot_valid_reg),
    .cpl0_valid_reg (cpl0_valid_reg),
    .cpl0_write_reg (cpl0_write_reg),
    .cpl0_tag_reg   (cpl0_tag_reg),
    .cpl1_valid_reg (cpl1_valid_reg),
    .cpl1_tag_reg   (cpl1_tag_reg)
);
