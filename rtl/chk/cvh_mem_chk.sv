// ============================================================================
// cvh_mem_chk.sv
// AXI4 master checks for the memory port
// ============================================================================
`include "cvh_defs.vh"

module cvh_mem_chk #(
    parameter MEM_READS = 48
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     init_done,
    input logic                     m_axi_awvalid,
    input logic                     m_axi_awready,
    input logic [`CVH_AXI_ID_W-1:0] m_axi_awid,
    input logic [    `CVH_PA_W-1:0] m_axi_awaddr,
    input logic [              7:0] m_axi_awlen,
    input logic [              2:0] m_axi_awsize,
    input logic [              1:0] m_axi_awburst,
    input logic                     m_axi_wvalid,
    input logic                     m_axi_wready,
    input logic [  `CVH_DATA_W-1:0] m_axi_wdata,
    input logic [  `CVH_STRB_W-1:0] m_axi_wstrb,
    input logic                     m_axi_wlast,
    input logic                     m_axi_wuser,
    input logic                     m_axi_bready,
    input logic                     m_axi_arvalid,
    input logic                     m_axi_arready,
    input logic [`CVH_AXI_ID_W-1:0] m_axi_arid,
    input logic [    `CVH_PA_W-1:0] m_axi_araddr,
    input logic [              7:0] m_axi_arlen,
    input logic [              2:0] m_axi_arsize,
    input logic [              1:0] m_axi_arburst,
    input logic                     m_axi_rvalid,
    input logic                     m_axi_rready,
    input logic [`CVH_AXI_ID_W-1:0] m_axi_rid,
    input logic                     m_axi_rlast,
    input logic                     rd_done_valid,
    input logic                     wr_done_valid,
    input logic                     wr_done_retry,
    input logic                     status_poison_all,
    input logic [              3:0] status_flt_used
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // --------------------------------------------------------------------------
  // Handshake stability
  // --------------------------------------------------------------------------
  a_ar_stable :
  assert property (m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid && $stable(
      {m_axi_arid, m_axi_araddr, m_axi_arlen, m_axi_arsize, m_axi_arburst}
  ))
  else $error("%m: AR dropped or changed before ready");

  a_aw_stable :
  assert property (m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(
      {m_axi_awid, m_axi_awaddr, m_axi_awlen, m_axi_awsize, m_axi_awburst}
  ))
  else $error("%m: AW dropped or changed before ready");

  a_w_stable :
  assert property (m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(
      {m_axi_wdata, m_axi_wstrb, m_axi_wlast, m_axi_wuser}
  ))
  else $error("%m: W dropped or changed before ready");

  // --------------------------------------------------------------------------
  // Fixed fields
  // --------------------------------------------------------------------------
  a_ar_form :
  assert property (m_axi_arvalid |-> m_axi_arid[`CVH_AXI_ID_W-1] == `CVH_AXI_ID_RD &&
      m_axi_araddr[`CVH_LINE_OFS_W-1:0] == '0 && m_axi_arlen == `CVH_AXI_LINE_LEN &&
      m_axi_arsize == `CVH_AXI_LINE_SIZE && m_axi_arburst == `CVH_AXI_BURST_INCR)
  else $error("%m: AR fields");

  a_aw_form :
  assert property (m_axi_awvalid |-> m_axi_awid[`CVH_AXI_ID_W-1] == `CVH_AXI_ID_WR &&
      m_axi_awaddr[`CVH_LINE_OFS_W-1:0] == '0 && m_axi_awlen == `CVH_AXI_LINE_LEN &&
      m_axi_awsize == `CVH_AXI_LINE_SIZE && m_axi_awburst == `CVH_AXI_BURST_INCR)
  else $error("%m: AW fields");

  a_w_strobes :
  assert property (m_axi_wvalid |-> &m_axi_wstrb)
  else $error("%m: partial strobes");

  a_ready_high :
  assert property ($past(rst_n) && $past(init_done) |-> m_axi_rready && m_axi_bready)
  else $error("%m: rready or bready low");

  a_ready_quiet :
  assert property (!$past(rst_n) || !$past(init_done) |-> !m_axi_rready && !m_axi_bready)
  else $error("%m: rready or bready high before initialization");

  // --------------------------------------------------------------------------
  // Reads in flight and ID reuse
  // --------------------------------------------------------------------------
  localparam IDS = 1 << (`CVH_AXI_ID_W - 1);

  logic [IDS-1:0] rd_open;
  int             rd_count;
  logic           ar_take;
  logic           r_end;

  assign ar_take = m_axi_arvalid && m_axi_arready;
  assign r_end   = m_axi_rvalid && m_axi_rready && m_axi_rlast && !m_axi_rid[`CVH_AXI_ID_W-1];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_open  <= '0;
      rd_count <= 0;
    end else begin
      if (r_end) rd_open[m_axi_rid[`CVH_AXI_ID_W-2:0]] <= 1'b0;
      if (ar_take) rd_open[m_axi_arid[`CVH_AXI_ID_W-2:0]] <= 1'b1;
      rd_count <= rd_count + int'(ar_take) - int'(r_end);
    end
  end

  a_read_pool :
  assert property (rd_count <= MEM_READS)
  else $error("%m: %0d reads in flight", rd_count);

  a_arid_free :
  assert property (ar_take |-> !rd_open[m_axi_arid[`CVH_AXI_ID_W-2:0]])
  else $error("%m: ARID %0d reused while in flight", m_axi_arid);

  // --------------------------------------------------------------------------
  // W after AW
  // --------------------------------------------------------------------------
  // A burst's first W beat may be valid only once its AW handshake has completed
  // at an earlier edge.
  int   aw_accepted;
  int   w_started;
  logic w_in_burst;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_accepted <= 0;
      w_started   <= 0;
      w_in_burst  <= 1'b0;
    end else begin
      aw_accepted <= aw_accepted + int'(m_axi_awvalid && m_axi_awready);
      if (m_axi_wvalid && m_axi_wready) begin
        if (!w_in_burst) w_started <= w_started + 1;
        w_in_burst <= !m_axi_wlast;
      end
    end
  end

  a_w_after_aw :
  assert property (m_axi_wvalid && !w_in_burst |-> aw_accepted > w_started)
  else $error("%m: W burst before its AW");

  a_w_two_beats :
  assert property (m_axi_wvalid && m_axi_wready && !w_in_burst |-> !m_axi_wlast)
  else $error("%m: one-beat W burst");

  // --------------------------------------------------------------------------
  // Failed-line table and poison flag
  // --------------------------------------------------------------------------
  a_flt_bound :
  assert property (status_flt_used <= 4'd8)
  else $error("%m: %0d lines in the failed-line table", status_flt_used);

  // The flag of the cycle before counts only when it was out of reset, because
  // a reset of one edge leaves the flag from before the reset in $past
  a_poison_sticky :
  assert property ($past(rst_n && status_poison_all) |-> status_poison_all)
  else $error("%m: slice poison flag cleared without reset");

  a_poison_after_full :
  assert property ($rose(status_poison_all) |-> status_flt_used == 4'd8)
  else $error("%m: poison flag set with room in the failed-line table");

  a_retry_is_done :
  assert property (wr_done_retry |-> wr_done_valid)
  else $error("%m: write retry without a response");

  // Every read that completes had an AR, and a retry never reports done early
  int reads_done;
  int reads_issued;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reads_done   <= 0;
      reads_issued <= 0;
    end else begin
      reads_done   <= reads_done + int'(rd_done_valid);
      reads_issued <= reads_issued + int'(m_axi_rvalid && m_axi_rready && m_axi_rlast &&
                                          !m_axi_rid[`CVH_AXI_ID_W-1]);
    end
  end

  a_done_after_last :
  assert property (reads_done <= reads_issued)
  else $error("%m: %0d reads done after %0d last beats", reads_done, reads_issued);

endmodule

bind cvh_mem cvh_mem_chk #(
    .MEM_READS(MEM_READS)
) u_mem_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .m_axi_awvalid(m_axi_awvalid),
    .m_axi_awready(m_axi_awready),
    .m_axi_awid   (m_axi_awid),
    .m_axi_awaddr (m_axi_awaddr),
    .m_axi_awlen  (m_axi_awlen),
    .m_axi_awsize (m_axi_awsize),
    .m_axi_awburst(m_axi_awburst),
    .m_axi_wvalid (m_axi_wvalid),
    .m_axi_wready (m_axi_wready),
    .m_axi_wdata  (m_axi_wdata),
    .m_axi_wstrb  (m_axi_wstrb),
    .m_axi_wlast  (m_axi_wlast),
    .m_axi_wuser  (m_axi_wuser),
    .init_done    (init_done),
    .m_axi_bready (m_axi_bready),
    .m_axi_arvalid(m_axi_arvalid),
    .m_axi_arready(m_axi_arready),
    .m_axi_arid   (m_axi_arid),
    .m_axi_araddr (m_axi_araddr),
    .m_axi_arlen  (m_axi_arlen),
    .m_axi_arsize (m_axi_arsize),
    .m_axi_arburst(m_axi_arburst),
    .m_axi_rvalid (m_axi_rvalid),
    .m_axi_rready (m_axi_rready),
    .m_axi_rid    (m_axi_rid),
    .m_axi_rlast  (m_axi_rlast),
    .rd_done_valid(rd_done_valid),
    .wr_done_valid(wr_done_valid),
    .wr_done_retry(wr_done_retry),
    .status_poison_all(status_poison_all),
    .status_flt_used(status_flt_used)
);
