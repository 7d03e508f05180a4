// ============================================================================
// cvh_mem.v
// Slice AXI4 master, read and write units
// ============================================================================
`include "cvh_defs.vh"
`include "cvh_regs.vh"

module cvh_mem #(
    parameter MEM_READS = 48,
    parameter TRACKERS  = 64,
    parameter LINE_BUFS = 64,
    parameter VICTIMS   = 64,
    parameter SF_SETS   = 8192
) (
    input  wire                                clk,
    input  wire                                rst_n,
    input  wire                                init_done,
    input  wire [  `CVH_MEM_RETRY_COUNT_W-1:0] ctrl_mem_retry,
    // Read requests from the trackers
    input  wire [                TRACKERS-1:0] trk_rd_req,
    input  wire [      TRACKERS*`CVH_LA_W-1:0] trk_la,
    output wire                                rd_issue_valid,
    output wire [        $clog2(TRACKERS)-1:0] rd_issue_trk,
    output wire                                rd_done_valid,
    output wire [        $clog2(TRACKERS)-1:0] rd_done_trk,
    // Buffer of each tracker and the hand-off to the buffer
    input  wire                                  rel_valid,
    input  wire [          $clog2(TRACKERS)-1:0] rel_trk,
    output wire [TRACKERS*$clog2(LINE_BUFS)-1:0] trk_buf,
    input  wire                                  det_valid,
    input  wire [          $clog2(TRACKERS)-1:0] det_trk,
    input  wire [               `CVH_CORE_W-1:0] det_src,
    input  wire [                `CVH_TXN_W-1:0] det_txn,
    input  wire [             `CVH_GSTATE_W-1:0] det_gstate,
    input  wire                                  det_need_ack,
    input  wire                                  det_hold,
    input  wire [           $clog2(SF_SETS)-1:0] det_set,
    input  wire [                           3:0] det_way,
    // Detached buffers
    output wire [                       LINE_BUFS-1:0] lb_data_req,
    output wire [           LINE_BUFS*`CVH_CORE_W-1:0] lb_src,
    output wire [            LINE_BUFS*`CVH_TXN_W-1:0] lb_txn,
    output wire [         LINE_BUFS*`CVH_GSTATE_W-1:0] lb_gstate,
    input  wire                                        data_sent_valid,
    input  wire [               $clog2(LINE_BUFS)-1:0] data_sent_buf,
    output wire [                       LINE_BUFS-1:0] lb_acking,
    input  wire [                  `CVH_RSP_SLOTS-1:0] lb_ack_valid,
    input  wire [`CVH_RSP_SLOTS*$clog2(LINE_BUFS)-1:0] lb_ack_buf,
    output wire [                       LINE_BUFS-1:0] lb_held,
    output wire [             LINE_BUFS*`CVH_LA_W-1:0] lb_la,
    output wire [                     LINE_BUFS*6-1:0] lb_wait_flags,
    input  wire [                       `CVH_LA_W-1:0] alloc_la,
    output wire                                        lb_line_hit,
    output wire [               $clog2(LINE_BUFS)-1:0] lb_line_idx,
    input  wire [                 $clog2(SF_SETS)-1:0] bw_set,
    output wire [                                11:0] lb_bw_ways,
    input  wire [                 $clog2(SF_SETS)-1:0] res_set,
    output wire                                        lb_set_held,
    output wire                                        lb_free_hold,
    output wire [                 $clog2(SF_SETS)-1:0] lb_free_set,
    // Victim hold query
    output wire [               `CVH_LA_W-1:0] hold_la,
    input  wire                                hold_hit,
    // Line buffer write
    output wire                                lb_wr_valid,
    output wire [         $clog2(LINE_BUFS):0] lb_wr_row,
    output wire [             `CVH_DATA_W-1:0] lb_wr_data,
    output wire                                lb_wr_poison,
    // Write requests from the victim entries
    input  wire [                 VICTIMS-1:0] vic_wr_req,
    input  wire [       VICTIMS*`CVH_LA_W-1:0] vic_la,
    output wire                                wr_issue_valid,
    output wire [         $clog2(VICTIMS)-1:0] wr_issue_vic,
    output wire                                wr_done_valid,
    output wire [         $clog2(VICTIMS)-1:0] wr_done_vic,
    output wire [                         1:0] wr_done_resp,
    output wire                                wr_done_retry,
    // Victim data read
    output wire                                vd_rd_valid,
    output wire [           $clog2(VICTIMS):0] vd_rd_row,
    input  wire                                vd_rd_data_valid,
    input  wire [             `CVH_DATA_W-1:0] vd_rd_data,
    input  wire                                vd_rd_poison,
    output wire [               `CVH_LA_W-1:0] vd_rd_la,
    // Error reports and status
    output wire [          `CVH_ERR_REP_W-1:0] rd_err_report,
    output wire [          `CVH_ERR_REP_W-1:0] wr_err_report,
    output wire                                status_poison_all,
    output wire [                         3:0] status_flt_used,
    // AXI4 write address
    output wire                                m_axi_awvalid,
    input  wire                                m_axi_awready,
    output wire [           `CVH_AXI_ID_W-1:0] m_axi_awid,
    output wire [               `CVH_PA_W-1:0] m_axi_awaddr,
    output wire [                         7:0] m_axi_awlen,
    output wire [                         2:0] m_axi_awsize,
    output wire [                         1:0] m_axi_awburst,
    // AXI4 write data
    output wire                                m_axi_wvalid,
    input  wire                                m_axi_wready,
    output wire [             `CVH_DATA_W-1:0] m_axi_wdata,
    output wire [             `CVH_STRB_W-1:0] m_axi_wstrb,
    output wire                                m_axi_wlast,
    output wire                                m_axi_wuser,
    // AXI4 write response
    input  wire                                m_axi_bvalid,
    output wire                                m_axi_bready,
    input  wire [           `CVH_AXI_ID_W-1:0] m_axi_bid,
    input  wire [                         1:0] m_axi_bresp,
    // AXI4 read address
    output wire                                m_axi_arvalid,
    input  wire                                m_axi_arready,
    output wire [           `CVH_AXI_ID_W-1:0] m_axi_arid,
    output wire [               `CVH_PA_W-1:0] m_axi_araddr,
    output wire [                         7:0] m_axi_arlen,
    output wire [                         2:0] m_axi_arsize,
    output wire [                         1:0] m_axi_arburst,
    // AXI4 read data
    input  wire                                m_axi_rvalid,
    output wire                                m_axi_rready,
    input  wire [           `CVH_AXI_ID_W-1:0] m_axi_rid,
    input  wire [             `CVH_DATA_W-1:0] m_axi_rdata,
    input  wire [                         1:0] m_axi_rresp,
    input  wire                                m_axi_rlast
);

  // ==========================================================================
  // Failed-line table
  // ==========================================================================
  wire                 flt_look_hit;
  wire                 flt_update_valid;
  wire                 flt_update_fail;
  wire [`CVH_LA_W-1:0] flt_update_la;
  wire                 flt_present;
  wire                 flt_full;
  wire                 poison_all;
  wire [          3:0] flt_used;
  wire [`CVH_LA_W-1:0] flt_look_la;

  cvh_mem_flt #(
      .LINES(8)
  ) u_flt (
      .clk           (clk),
      .rst_n         (rst_n),
      .look_la       (flt_look_la),
      .look_hit      (flt_look_hit),
      .update_valid  (flt_update_valid),
      .update_fail   (flt_update_fail),
      .update_la     (flt_update_la),
      .update_present(flt_present),
      .update_full   (flt_full),
      .poison_all    (poison_all),
      .used          (flt_used)
  );

  assign status_poison_all = poison_all;
  assign status_flt_used   = flt_used;
  assign hold_la           = flt_look_la;

  // ==========================================================================
  // Reads
  // ==========================================================================
  cvh_mem_rd #(
      .MEM_READS(MEM_READS),
      .TRACKERS (TRACKERS),
      .LINE_BUFS(LINE_BUFS),
      .SF_SETS  (SF_SETS)
  ) u_rd (
      .clk           (clk),
      .rst_n         (rst_n),
      .init_done     (init_done),
      .ctrl_mem_retry(ctrl_mem_retry),
      .trk_rd_req    (trk_rd_req),
      .trk_la        (trk_la),
      .rd_issue_valid(rd_issue_valid),
      .rd_issue_trk  (rd_issue_trk),
      .rd_done_valid (rd_done_valid),
      .rd_done_trk   (rd_done_trk),
      .rel_valid     (rel_valid),
      .rel_trk       (rel_trk),
      .trk_buf       (trk_buf),
      .det_valid     (det_valid),
      .det_trk       (det_trk),
      .det_src       (det_src),
      .det_txn       (det_txn),
      .det_gstate    (det_gstate),
      .det_need_ack  (det_need_ack),
      .det_hold      (det_hold),
      .det_set       (det_set),
      .det_way       (det_way),
      .lb_data_req   (lb_data_req),
      .lb_src        (lb_src),
      .lb_txn        (lb_txn),
      .lb_gstate     (lb_gstate),
      .data_sent_valid(data_sent_valid),
      .data_sent_buf (data_sent_buf),
      .lb_acking     (lb_acking),
      .ack_valid     (lb_ack_valid),
      .ack_buf       (lb_ack_buf),
      .lb_held       (lb_held),
      .lb_la         (lb_la),
      .lb_wait_flags (lb_wait_flags),
      .alloc_la      (alloc_la),
      .line_hit      (lb_line_hit),
      .line_idx      (lb_line_idx),
      .bw_set        (bw_set),
      .bw_ways       (lb_bw_ways),
      .res_set       (res_set),
      .res_set_held  (lb_set_held),
      .free_hold     (lb_free_hold),
      .free_set      (lb_free_set),
      .hold_la       (flt_look_la),
      .hold_hit      (hold_hit),
      .flt_look_hit  (flt_look_hit),
      .poison_all    (poison_all),
      .lb_wr_valid   (lb_wr_valid),
      .lb_wr_row     (lb_wr_row),
      .lb_wr_data    (lb_wr_data),
      .lb_wr_poison  (lb_wr_poison),
      .rd_err_report (rd_err_report),
      .m_axi_arvalid (m_axi_arvalid),
      .m_axi_arready (m_axi_arready),
      .m_axi_arid    (m_axi_arid),
      .m_axi_araddr  (m_axi_araddr),
      .m_axi_arlen   (m_axi_arlen),
      .m_axi_arsize  (m_axi_arsize),
      .m_axi_arburst (m_axi_arburst),
      .m_axi_rvalid  (m_axi_rvalid),
      .m_axi_rready  (m_axi_rready),
      .m_axi_rid     (m_axi_rid),
      .m_axi_rdata   (m_axi_rdata),
      .m_axi_rresp   (m_axi_rresp),
      .m_axi_rlast   (m_axi_rlast)
  );

  // ==========================================================================
  // Writes
  // ==========================================================================
  cvh_mem_wr #(
      .VICTIMS(VICTIMS)
  ) u_wr (
      .clk             (clk),
      .rst_n           (rst_n),
      .init_done       (init_done),
      .ctrl_mem_retry  (ctrl_mem_retry),
      .vic_wr_req      (vic_wr_req),
      .vic_la          (vic_la),
      .wr_issue_valid  (wr_issue_valid),
      .wr_issue_vic    (wr_issue_vic),
      .wr_done_valid   (wr_done_valid),
      .wr_done_vic     (wr_done_vic),
      .wr_done_resp    (wr_done_resp),
      .wr_done_retry   (wr_done_retry),
      .vd_rd_valid     (vd_rd_valid),
      .vd_rd_row       (vd_rd_row),
      .vd_rd_data_valid(vd_rd_data_valid),
      .vd_rd_data      (vd_rd_data),
      .vd_rd_poison    (vd_rd_poison),
      .vd_rd_la        (vd_rd_la),
      .flt_used        (flt_used),
      .flt_update_valid(flt_update_valid),
      .flt_update_fail (flt_update_fail),
      .flt_update_la   (flt_update_la),
      .flt_present     (flt_present),
      .flt_full        (flt_full),
      .wr_err_report   (wr_err_report),
      .m_axi_awvalid   (m_axi_awvalid),
      .m_axi_awready   (m_axi_awready),
      .m_axi_awid      (m_axi_awid),
      .m_axi_awaddr    (m_axi_awaddr),
      .m_axi_awlen     (m_axi_awlen),
      .m_axi_awsize    (m_axi_awsize),
      .m_axi_awburst   (m_axi_awburst),
      .m_axi_wvalid    (m_axi_wvalid),
      .m_axi_wready    (m_axi_wready),
      .m_axi_wdata     (m_axi_wdata),
      .m_axi_wstrb     (m_axi_wstrb),
      .m_axi_wlast     (m_axi_wlast),
      .m_axi_wuser     (m_axi_wuser),
      .m_axi_bvalid    (m_axi_bvalid),
      .m_axi_bready    (m_axi_bready),
      .m_axi_bid       (m_axi_bid),
      .m_axi_bresp     (m_axi_bresp)
  );

endmodule
