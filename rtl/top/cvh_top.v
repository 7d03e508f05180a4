// ============================================================================
// cvh_top.v
// Corcovado-HN home node top level
// ============================================================================
`include "cvh_defs.vh"
`include "cvh_regs.vh"

module cvh_top #(
    parameter SF_SETS   = 8192,
    parameter MEM_READS = 48,
    parameter TRACKERS  = 64,
    parameter VICTIMS   = 64
) (
    input  wire                                                  clk,
    input  wire                                                  rst_n,
    output wire                                                  irq_error,
    output wire                                                  irq_timeout,
    input  wire [                               `CVH_SLICES-1:0] s_req_valid,
    output wire [                               `CVH_SLICES-1:0] s_req_ready,
    input  wire [               `CVH_SLICES*(`CVH_REQ_OP_W)-1:0] s_req_opcode,
    input  wire [                   `CVH_SLICES*(`CVH_PA_W)-1:0] s_req_addr,
    input  wire [                 `CVH_SLICES*(`CVH_CORE_W)-1:0] s_req_src,
    input  wire [                  `CVH_SLICES*(`CVH_TXN_W)-1:0] s_req_txn,
    input  wire [                               `CVH_SLICES-1:0] s_req_resv,
    input  wire [                 `CVH_SLICES*(`CVH_ATOP_W)-1:0] s_req_atop,
    input  wire [                               `CVH_SLICES-1:0] s_req_atsize,
    input  wire [                          `CVH_SLICES*(64)-1:0] s_req_operand,
    input  wire [                          `CVH_SLICES*(64)-1:0] s_req_compare,
    output wire [            `CVH_SLICES*(`CVH_REQ_CLASSES)-1:0] s_req_crd,
    input  wire [                               `CVH_SLICES-1:0] s_rsp_valid,
    output wire [                               `CVH_SLICES-1:0] s_rsp_ready,
    input  wire [              `CVH_SLICES*(`CVH_RSP_SLOTS)-1:0] s_rsp_slot_valid,
    input  wire [`CVH_SLICES*(`CVH_RSP_SLOTS*`CVH_RSP_OP_W)-1:0] s_rsp_opcode,
    input  wire [  `CVH_SLICES*(`CVH_RSP_SLOTS*`CVH_HTID_W)-1:0] s_rsp_htid,
    input  wire [  `CVH_SLICES*(`CVH_RSP_SLOTS*`CVH_CORE_W)-1:0] s_rsp_src,
    output wire [                               `CVH_SLICES-1:0] s_rsp_crd,
    input  wire [                               `CVH_SLICES-1:0] s_dat_valid,
    output wire [                               `CVH_SLICES-1:0] s_dat_ready,
    input  wire [              `CVH_SLICES*(`CVH_SDAT_OP_W)-1:0] s_dat_opcode,
    input  wire [                 `CVH_SLICES*(`CVH_HTID_W)-1:0] s_dat_htid,
    input  wire [                 `CVH_SLICES*(`CVH_CORE_W)-1:0] s_dat_src,
    input  wire [                   `CVH_SLICES*(`CVH_PA_W)-1:0] s_dat_addr,
    input  wire [                               `CVH_SLICES-1:0] s_dat_dirty,
    input  wire [                               `CVH_SLICES-1:0] s_dat_beat,
    input  wire [                 `CVH_SLICES*(`CVH_DATA_W)-1:0] s_dat_data,
    input  wire [                               `CVH_SLICES-1:0] s_dat_poison,
    output wire [                               `CVH_SLICES-1:0] s_dat_crd,
    output wire [                               `CVH_SLICES-1:0] m_snp_valid,
    input  wire [                               `CVH_SLICES-1:0] m_snp_ready,
    output wire [               `CVH_SLICES*(`CVH_SNP_OP_W)-1:0] m_snp_opcode,
    output wire [                   `CVH_SLICES*(`CVH_PA_W)-1:0] m_snp_addr,
    output wire [                  `CVH_SLICES*(`CVH_CORES)-1:0] m_snp_targets,
    output wire [                 `CVH_SLICES*(`CVH_HTID_W)-1:0] m_snp_htid,
    output wire [                 `CVH_SLICES*(`CVH_CORE_W)-1:0] m_snp_fwd_core,
    output wire [                  `CVH_SLICES*(`CVH_TXN_W)-1:0] m_snp_fwd_txn,
    output wire [                               `CVH_SLICES-1:0] m_rsp_valid,
    input  wire [                               `CVH_SLICES-1:0] m_rsp_ready,
    output wire [              `CVH_SLICES*(`CVH_MRSP_OP_W)-1:0] m_rsp_opcode,
    output wire [                 `CVH_SLICES*(`CVH_CORE_W)-1:0] m_rsp_tgt,
    output wire [                  `CVH_SLICES*(`CVH_TXN_W)-1:0] m_rsp_txn,
    output wire [                 `CVH_SLICES*(`CVH_HTID_W)-1:0] m_rsp_htid,
    output wire [                               `CVH_SLICES-1:0] m_rsp_dirty,
    output wire [                `CVH_SLICES*(`CVH_CLASS_W)-1:0] m_rsp_class,
    output wire [                               `CVH_SLICES-1:0] m_dat_valid,
    input  wire [                               `CVH_SLICES-1:0] m_dat_ready,
    output wire [              `CVH_SLICES*(`CVH_MDAT_OP_W)-1:0] m_dat_opcode,
    output wire [                 `CVH_SLICES*(`CVH_CORE_W)-1:0] m_dat_tgt,
    output wire [                  `CVH_SLICES*(`CVH_TXN_W)-1:0] m_dat_txn,
    output wire [                 `CVH_SLICES*(`CVH_HTID_W)-1:0] m_dat_htid,
    output wire [               `CVH_SLICES*(`CVH_GSTATE_W)-1:0] m_dat_state,
    output wire [                               `CVH_SLICES-1:0] m_dat_beat,
    output wire [                 `CVH_SLICES*(`CVH_DATA_W)-1:0] m_dat_data,
    output wire [                               `CVH_SLICES-1:0] m_dat_poison,
    output wire [                               `CVH_SLICES-1:0] m_axi_awvalid,
    input  wire [                               `CVH_SLICES-1:0] m_axi_awready,
    output wire [               `CVH_SLICES*(`CVH_AXI_ID_W)-1:0] m_axi_awid,
    output wire [                   `CVH_SLICES*(`CVH_PA_W)-1:0] m_axi_awaddr,
    output wire [                           `CVH_SLICES*(8)-1:0] m_axi_awlen,
    output wire [                           `CVH_SLICES*(3)-1:0] m_axi_awsize,
    output wire [                           `CVH_SLICES*(2)-1:0] m_axi_awburst,
    output wire [                               `CVH_SLICES-1:0] m_axi_wvalid,
    input  wire [                               `CVH_SLICES-1:0] m_axi_wready,
    output wire [                 `CVH_SLICES*(`CVH_DATA_W)-1:0] m_axi_wdata,
    output wire [                 `CVH_SLICES*(`CVH_STRB_W)-1:0] m_axi_wstrb,
    output wire [                               `CVH_SLICES-1:0] m_axi_wlast,
    output wire [                               `CVH_SLICES-1:0] m_axi_wuser,
    input  wire [                               `CVH_SLICES-1:0] m_axi_bvalid,
    output wire [                               `CVH_SLICES-1:0] m_axi_bready,
    input  wire [               `CVH_SLICES*(`CVH_AXI_ID_W)-1:0] m_axi_bid,
    input  wire [                           `CVH_SLICES*(2)-1:0] m_axi_bresp,
    output wire [                               `CVH_SLICES-1:0] m_axi_arvalid,
    input  wire [                               `CVH_SLICES-1:0] m_axi_arready,
    output wire [               `CVH_SLICES*(`CVH_AXI_ID_W)-1:0] m_axi_arid,
    output wire [                   `CVH_SLICES*(`CVH_PA_W)-1:0] m_axi_araddr,
    output wire [                           `CVH_SLICES*(8)-1:0] m_axi_arlen,
    output wire [                           `CVH_SLICES*(3)-1:0] m_axi_arsize,
    output wire [                           `CVH_SLICES*(2)-1:0] m_axi_arburst,
    input  wire [                               `CVH_SLICES-1:0] m_axi_rvalid,
    output wire [                               `CVH_SLICES-1:0] m_axi_rready,
    input  wire [               `CVH_SLICES*(`CVH_AXI_ID_W)-1:0] m_axi_rid,
    input  wire [                 `CVH_SLICES*(`CVH_DATA_W)-1:0] m_axi_rdata,
    input  wire [                           `CVH_SLICES*(2)-1:0] m_axi_rresp,
    input  wire [                               `CVH_SLICES-1:0] m_axi_rlast,
    input  wire                                                  s_axi_awvalid,
    output wire                                                  s_axi_awready,
    input  wire [                              `CVH_IO_ID_W-1:0] s_axi_awid,
    input  wire [                                 `CVH_PA_W-1:0] s_axi_awaddr,
    input  wire [                                         8-1:0] s_axi_awlen,
    input  wire [                                         3-1:0] s_axi_awsize,
    input  wire [                                         2-1:0] s_axi_awburst,
    input  wire                                                  s_axi_awlock,
    input  wire [                                         4-1:0] s_axi_awcache,
    input  wire [                                         3-1:0] s_axi_awprot,
    input  wire                                                  s_axi_wvalid,
    output wire                                                  s_axi_wready,
    input  wire [                               `CVH_DATA_W-1:0] s_axi_wdata,
    input  wire [                               `CVH_STRB_W-1:0] s_axi_wstrb,
    input  wire                                                  s_axi_wlast,
    output wire                                                  s_axi_bvalid,
    input  wire                                                  s_axi_bready,
    output wire [                              `CVH_IO_ID_W-1:0] s_axi_bid,
    output wire [                                         2-1:0] s_axi_bresp,
    input  wire                                                  s_axi_arvalid,
    output wire                                                  s_axi_arready,
    input  wire [                              `CVH_IO_ID_W-1:0] s_axi_arid,
    input  wire [                                 `CVH_PA_W-1:0] s_axi_araddr,
    input  wire [                                         8-1:0] s_axi_arlen,
    input  wire [                                         3-1:0] s_axi_arsize,
    input  wire [                                         2-1:0] s_axi_arburst,
    input  wire                                                  s_axi_arlock,
    input  wire [                                         4-1:0] s_axi_arcache,
    input  wire [                                         3-1:0] s_axi_arprot,
    output wire                                                  s_axi_rvalid,
    input  wire                                                  s_axi_rready,
    output wire [                              `CVH_IO_ID_W-1:0] s_axi_rid,
    output wire [                               `CVH_DATA_W-1:0] s_axi_rdata,
    output wire [                                         2-1:0] s_axi_rresp,
    output wire                                                  s_axi_rlast,
    input  wire                                                  s_apb_psel,
    input  wire                                                  s_apb_penable,
    input  wire                                                  s_apb_pwrite,
    input  wire [                           `CVH_APB_ADDR_W-1:0] s_apb_paddr,
    input  wire [                           `CVH_APB_DATA_W-1:0] s_apb_pwdata,
    input  wire [                                         4-1:0] s_apb_pstrb,
    input  wire [                                         3-1:0] s_apb_pprot,
    output wire                                                  s_apb_pready,
    output wire [                           `CVH_APB_DATA_W-1:0] s_apb_prdata,
    output wire                                                  s_apb_pslverr
);

  localparam RSP_OP_W = `CVH_RSP_SLOTS * `CVH_RSP_OP_W;
  localparam RSP_HTID_W = `CVH_RSP_SLOTS * `CVH_HTID_W;
  localparam RSP_SRC_W = `CVH_RSP_SLOTS * `CVH_CORE_W;
  localparam DATA_W = `CVH_APB_DATA_W;
  localparam CLASSES = `CVH_ERR_CLASSES;

  wire [        `CVH_SLICES-1:0] win_valid;
  wire                           win_write;
  wire [   `CVH_SLICE_OFS_W-1:0] win_offset;
  wire [             DATA_W-1:0] win_wdata;
  wire [                    3:0] win_wstrb;
  wire [ `CVH_SLICES*DATA_W-1:0] win_rdata;
  wire [`CVH_SLICES*CLASSES-1:0] err_event;

  // Register controls
  wire                              scrub_en;
  wire                              timeout_en;
  wire [`CVH_SCRUB_RATE_RATE_W-1:0] scrub_rate;
  wire [`CVH_MEM_RETRY_COUNT_W-1:0] mem_retry;
  wire [  `CVH_TIMEOUT_LIMIT_W-1:0] timeout_limit;
  wire                              inj_arm;
  wire [`CVH_INJ_CTRL_TARGET_W-1:0] inj_target;
  wire                              inj_double;
  wire                              inj_repeat;
  wire                              inj_random;
  wire [`CVH_INJ_CTRL_SLICES_W-1:0] inj_slices;
  wire [ `CVH_INJ_INTERVAL_N_W-1:0] inj_interval;
  wire [    `CVH_INJ_POS_BIT_W-1:0] inj_bit;
  wire [   `CVH_INJ_POS_WORD_W-1:0] inj_word;

  // Injection done. ARM is cleared once every selected slice has made its
  // single injection; a slice that is done is disarmed until then.
  wire [`CVH_SLICES-1:0] slice_inj_done;
  reg  [`CVH_SLICES-1:0] inj_done_seen_reg;
  wire [`CVH_SLICES-1:0] inj_done_now = inj_done_seen_reg | slice_inj_done;
  wire                   inj_done = inj_arm && !inj_repeat && ((inj_done_now & inj_slices) == inj_slices);

  always @(posedge clk) begin
    if (!rst_n) begin
      inj_done_seen_reg <= {`CVH_SLICES{1'b0}};
    end else if (!inj_arm || inj_repeat || inj_done) begin
      inj_done_seen_reg <= {`CVH_SLICES{1'b0}};
    end else begin
      inj_done_seen_reg <= inj_done_now;
    end
  end

  // ==========================================================================
  // I/O line operations between the bridge and the slices
  // ==========================================================================

  localparam IO_LA_W = `CVH_SLICES * `CVH_LA_W;
  localparam IO_TAG_W = `CVH_SLICES * `CVH_IO_TAG_W;
  localparam IO_STRB_W = `CVH_SLICES * `CVH_LINE_STRB_W;
  localparam IO_LINE_W = `CVH_SLICES * `CVH_LINE_W;
  localparam IO_DATA_W = `CVH_SLICES * `CVH_DATA_W;

  wire [`CVH_SLICES-1:0] io_req_valid;
  wire [`CVH_SLICES-1:0] io_req_ready;
  wire [`CVH_SLICES-1:0] io_req_write;
  wire [    IO_LA_W-1:0] io_req_la;
  wire [   IO_TAG_W-1:0] io_req_tag;
  wire [  IO_STRB_W-1:0] io_req_strb;
  wire [  IO_LINE_W-1:0] io_req_data;
  wire [`CVH_SLICES-1:0] io_cpl_valid;
  wire [`CVH_SLICES-1:0] io_cpl_ready;
  wire [   IO_TAG_W-1:0] io_cpl_tag;
  wire [`CVH_SLICES-1:0] io_cpl_write;
  wire [`CVH_SLICES-1:0] io_cpl_beat;
  wire [  IO_DATA_W-1:0] io_cpl_data;
  wire [`CVH_SLICES-1:0] io_cpl_poison;

  // ==========================================================================
  // Slices
  // ==========================================================================

  genvar k;
  generate
    for (k = 0; k < `CVH_SLICES; k = k + 1) begin : g_slice
      wire [`CVH_ERR_SLOTS*`CVH_ERR_REP_W-1:0] err_reports;
      wire                                     status_recovering;
      wire                                     status_poison_all;
      wire [                              3:0] status_flt_used;

      cvh_slice #(
          .SF_SETS  (SF_SETS),
          .MEM_READS(MEM_READS),
          .TRACKERS (TRACKERS),
          .VICTIMS  (VICTIMS)
      ) u_slice (
          .clk             (clk),
          .rst_n           (rst_n),
          .slice_id        (k[`CVH_SLICE_W-1:0]),
          .s_req_valid     (s_req_valid[k]),
          .s_req_ready     (s_req_ready[k]),
          .s_req_opcode    (s_req_opcode[k*`CVH_REQ_OP_W+:`CVH_REQ_OP_W]),
          .s_req_addr      (s_req_addr[k*`CVH_PA_W+:`CVH_PA_W]),
          .s_req_src       (s_req_src[k*`CVH_CORE_W+:`CVH_CORE_W]),
          .s_req_txn       (s_req_txn[k*`CVH_TXN_W+:`CVH_TXN_W]),
          .s_req_resv      (s_req_resv[k]),
          .s_req_atop      (s_req_atop[k*`CVH_ATOP_W+:`CVH_ATOP_W]),
          .s_req_atsize    (s_req_atsize[k]),
          .s_req_operand   (s_req_operand[k*64+:64]),
          .s_req_compare   (s_req_compare[k*64+:64]),
          .s_req_crd       (s_req_crd[k*`CVH_REQ_CLASSES+:`CVH_REQ_CLASSES]),
          .s_rsp_valid     (s_rsp_valid[k]),
          .s_rsp_ready     (s_rsp_ready[k]),
          .s_rsp_slot_valid(s_rsp_slot_valid[k*`CVH_RSP_SLOTS+:`CVH_RSP_SLOTS]),
          .s_rsp_opcode    (s_rsp_opcode[k*RSP_OP_W+:RSP_OP_W]),
          .s_rsp_htid      (s_rsp_htid[k*RSP_HTID_W+:RSP_HTID_W]),
          .s_rsp_src       (s_rsp_src[k*RSP_SRC_W+:RSP_SRC_W]),
          .s_rsp_crd       (s_rsp_crd[k]),
          .s_dat_valid     (s_dat_valid[k]),
          .s_dat_ready     (s_dat_ready[k]),
          .s_dat_opcode    (s_dat_opcode[k*`CVH_SDAT_OP_W+:`CVH_SDAT_OP_W]),
          .s_dat_htid      (s_dat_htid[k*`CVH_HTID_W+:`CVH_HTID_W]),
          .s_dat_src       (s_dat_src[k*`CVH_CORE_W+:`CVH_CORE_W]),
          .s_dat_addr      (s_dat_addr[k*`CVH_PA_W+:`CVH_PA_W]),
          .s_dat_dirty     (s_dat_dirty[k]),
          .s_dat_beat      (s_dat_beat[k]),
          .s_dat_data      (s_dat_data[k*`CVH_DATA_W+:`CVH_DATA_W]),
          .s_dat_poison    (s_dat_poison[k]),
          .s_dat_crd       (s_dat_crd[k]),
          .m_snp_valid     (m_snp_valid[k]),
          .m_snp_ready     (m_snp_ready[k]),
          .m_snp_opcode    (m_snp_opcode[k*`CVH_SNP_OP_W+:`CVH_SNP_OP_W]),
          .m_snp_addr      (m_snp_addr[k*`CVH_PA_W+:`CVH_PA_W]),
          .m_snp_targets   (m_snp_targets[k*`CVH_CORES+:`CVH_CORES]),
          .m_snp_htid      (m_snp_htid[k*`CVH_HTID_W+:`CVH_HTID_W]),
          .m_snp_fwd_core  (m_snp_fwd_core[k*`CVH_CORE_W+:`CVH_CORE_W]),
          .m_snp_fwd_txn   (m_snp_fwd_txn[k*`CVH_TXN_W+:`CVH_TXN_W]),
          .m_rsp_valid     (m_rsp_valid[k]),
          .m_rsp_ready     (m_rsp_ready[k]),
          .m_rsp_opcode    (m_rsp_opcode[k*`CVH_MRSP_OP_W+:`CVH_MRSP_OP_W]),
          .m_rsp_tgt       (m_rsp_tgt[k*`CVH_CORE_W+:`CVH_CORE_W]),
          .m_rsp_txn       (m_rsp_txn[k*`CVH_TXN_W+:`CVH_TXN_W]),
          .m_rsp_htid      (m_rsp_htid[k*`CVH_HTID_W+:`CVH_HTID_W]),
          .m_rsp_dirty     (m_rsp_dirty[k]),
          .m_rsp_class     (m_rsp_class[k*`CVH_CLASS_W+:`CVH_CLASS_W]),
          .m_dat_valid     (m_dat_valid[k]),
          .m_dat_ready     (m_dat_ready[k]),
          .m_dat_opcode    (m_dat_opcode[k*`CVH_MDAT_OP_W+:`CVH_MDAT_OP_W]),
          .m_dat_tgt       (m_dat_tgt[k*`CVH_CORE_W+:`CVH_CORE_W]),
          .m_dat_txn       (m_dat_txn[k*`CVH_TXN_W+:`CVH_TXN_W]),
          .m_dat_htid      (m_dat_htid[k*`CVH_HTID_W+:`CVH_HTID_W]),
          .m_dat_state     (m_dat_state[k*`CVH_GSTATE_W+:`CVH_GSTATE_W]),
          .m_dat_beat      (m_dat_beat[k]),
          .m_dat_data      (m_dat_data[k*`CVH_DATA_W+:`CVH_DATA_W]),
          .m_dat_poison    (m_dat_poison[k]),
          .m_axi_awvalid   (m_axi_awvalid[k]),
          .m_axi_awready   (m_axi_awready[k]),
          .m_axi_awid      (m_axi_awid[k*`CVH_AXI_ID_W+:`CVH_AXI_ID_W]),
          .m_axi_awaddr    (m_axi_awaddr[k*`CVH_PA_W+:`CVH_PA_W]),
          .m_axi_awlen     (m_axi_awlen[k*8+:8]),
          .m_axi_awsize    (m_axi_awsize[k*3+:3]),
          .m_axi_awburst   (m_axi_awburst[k*2+:2]),
          .m_axi_wvalid    (m_axi_wvalid[k]),
          .m_axi_wready    (m_axi_wready[k]),
          .m_axi_wdata     (m_axi_wdata[k*`CVH_DATA_W+:`CVH_DATA_W]),
          .m_axi_wstrb     (m_axi_wstrb[k*`CVH_STRB_W+:`CVH_STRB_W]),
          .m_axi_wlast     (m_axi_wlast[k]),
          .m_axi_wuser     (m_axi_wuser[k]),
          .m_axi_bvalid    (m_axi_bvalid[k]),
          .m_axi_bready    (m_axi_bready[k]),
          .m_axi_bid       (m_axi_bid[k*`CVH_AXI_ID_W+:`CVH_AXI_ID_W]),
          .m_axi_bresp     (m_axi_bresp[k*2+:2]),
          .m_axi_arvalid   (m_axi_arvalid[k]),
          .m_axi_arready   (m_axi_arready[k]),
          .m_axi_arid      (m_axi_arid[k*`CVH_AXI_ID_W+:`CVH_AXI_ID_W]),
          .m_axi_araddr    (m_axi_araddr[k*`CVH_PA_W+:`CVH_PA_W]),
          .m_axi_arlen     (m_axi_arlen[k*8+:8]),
          .m_axi_arsize    (m_axi_arsize[k*3+:3]),
          .m_axi_arburst   (m_axi_arburst[k*2+:2]),
          .m_axi_rvalid    (m_axi_rvalid[k]),
          .m_axi_rready    (m_axi_rready[k]),
          .m_axi_rid       (m_axi_rid[k*`CVH_AXI_ID_W+:`CVH_AXI_ID_W]),
          .m_axi_rdata     (m_axi_rdata[k*`CVH_DATA_W+:`CVH_DATA_W]),
          .m_axi_rresp     (m_axi_rresp[k*2+:2]),
          .m_axi_rlast     (m_axi_rlast[k]),

          .io_req_valid (io_req_valid[k]),
          .io_req_ready (io_req_ready[k]),
          .io_req_write (io_req_write[k]),
          .io_req_la    (io_req_la[k*`CVH_LA_W+:`CVH_LA_W]),
          .io_req_tag   (io_req_tag[k*`CVH_IO_TAG_W+:`CVH_IO_TAG_W]),
          .io_req_strb  (io_req_strb[k*`CVH_LINE_STRB_W+:`CVH_LINE_STRB_W]),
          .io_req_data  (io_req_data[k*`CVH_LINE_W+:`CVH_LINE_W]),
          .io_cpl_valid (io_cpl_valid[k]),
          .io_cpl_ready (io_cpl_ready[k]),
          .io_cpl_tag   (io_cpl_tag[k*`CVH_IO_TAG_W+:`CVH_IO_TAG_W]),
          .io_cpl_write (io_cpl_write[k]),
          .io_cpl_beat  (io_cpl_beat[k]),
          .io_cpl_data  (io_cpl_data[k*`CVH_DATA_W+:`CVH_DATA_W]),
          .io_cpl_poison(io_cpl_poison[k]),

          .ctrl_scrub_en     (scrub_en),
          .ctrl_scrub_rate   (scrub_rate),
          .ctrl_mem_retry    (mem_retry),
          .ctrl_timeout_en   (timeout_en),
          .ctrl_timeout_limit(timeout_limit),
          .inj_arm           (inj_arm && inj_slices[k] && !inj_done_seen_reg[k]),
          .inj_target        (inj_target),
          .inj_double        (inj_double),
          .inj_repeat        (inj_repeat),
          .inj_random        (inj_random),
          .inj_interval      (inj_interval),
          .inj_bit           (inj_bit),
          .inj_word          (inj_word),
          .inj_done          (slice_inj_done[k]),
          .err_reports       (err_reports),
          .status_recovering (status_recovering),
          .status_poison_all (status_poison_all),
          .status_flt_used   (status_flt_used)
      );

      cvh_err u_err (
          .clk                    (clk),
          .rst_n                  (rst_n),
          .init_done              (s_req_ready[k]),
          .err_reports            (err_reports),
          .status_recovering      (status_recovering),
          .status_poison_all      (status_poison_all),
          .status_flt_used        (status_flt_used),
          .win_valid              (win_valid[k]),
          .win_write              (win_write),
          .win_offset             (win_offset),
          .win_wdata              (win_wdata),
          .win_wstrb              (win_wstrb),
          .win_rdata              (win_rdata[k*DATA_W+:DATA_W]),
          .err_event              (err_event[k*CLASSES+:CLASSES])
      );
    end
  endgenerate

  // ==========================================================================
  // Register block
  // ==========================================================================


  // A slice has initialized once its s_req_ready is high.
  cvh_regs #(
      .SF_SETS  (SF_SETS),
      .MEM_READS(MEM_READS),
      .TRACKERS (TRACKERS),
      .VICTIMS  (VICTIMS)
  ) u_regs (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_apb_psel     (s_apb_psel),
      .s_apb_penable  (s_apb_penable),
      .s_apb_pwrite   (s_apb_pwrite),
      .s_apb_paddr    (s_apb_paddr),
      .s_apb_pwdata   (s_apb_pwdata),
      .s_apb_pstrb    (s_apb_pstrb),
      .s_apb_pprot    (s_apb_pprot),
      .s_apb_pready   (s_apb_pready),
      .s_apb_prdata   (s_apb_prdata),
      .s_apb_pslverr  (s_apb_pslverr),
      .slice_init_done(s_req_ready),
      .err_event      (err_event),
      .win_valid      (win_valid),
      .win_write      (win_write),
      .win_offset     (win_offset),
      .win_wdata      (win_wdata),
      .win_wstrb      (win_wstrb),
      .win_rdata      (win_rdata),
      .scrub_en       (scrub_en),
      .timeout_en     (timeout_en),
      .scrub_rate     (scrub_rate),
      .mem_retry      (mem_retry),
      .timeout_limit  (timeout_limit),
      .inj_arm        (inj_arm),
      .inj_target     (inj_target),
      .inj_double     (inj_double),
      .inj_repeat     (inj_repeat),
      .inj_random     (inj_random),
      .inj_slices     (inj_slices),
      .inj_interval   (inj_interval),
      .inj_bit        (inj_bit),
      .inj_word       (inj_word),
      .inj_done       (inj_done),
      .irq_error      (irq_error),
      .irq_timeout    (irq_timeout)
  );

  // ==========================================================================
  // I/O bridge
  // ==========================================================================

  // The bridge opens two cycles after the last slice initializes, once every
  // slice has begun to return its initial credits.
  reg [1:0] io_open_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      io_open_reg <= 2'b00;
    end else begin
      io_open_reg <= {io_open_reg[0], &s_req_ready};
    end
  end

  cvh_iobridge u_iobridge (
      .clk          (clk),
      .rst_n        (rst_n),
      .init_done_all(io_open_reg[1]),
      .s_axi_awvalid(s_axi_awvalid),
      .s_axi_awready(s_axi_awready),
      .s_axi_awid   (s_axi_awid),
      .s_axi_awaddr (s_axi_awaddr),
      .s_axi_awlen  (s_axi_awlen),
      .s_axi_awsize (s_axi_awsize),
      .s_axi_awburst(s_axi_awburst),
      .s_axi_awlock (s_axi_awlock),
      .s_axi_awcache(s_axi_awcache),
      .s_axi_awprot (s_axi_awprot),
      .s_axi_wvalid (s_axi_wvalid),
      .s_axi_wready (s_axi_wready),
      .s_axi_wdata  (s_axi_wdata),
      .s_axi_wstrb  (s_axi_wstrb),
      .s_axi_wlast  (s_axi_wlast),
      .s_axi_bvalid (s_axi_bvalid),
      .s_axi_bready (s_axi_bready),
      .s_axi_bid    (s_axi_bid),
      .s_axi_bresp  (s_axi_bresp),
      .s_axi_arvalid(s_axi_arvalid),
      .s_axi_arready(s_axi_arready),
      .s_axi_arid   (s_axi_arid),
      .s_axi_araddr (s_axi_araddr),
      .s_axi_arlen  (s_axi_arlen),
      .s_axi_arsize (s_axi_arsize),
      .s_axi_arburst(s_axi_arburst),
      .s_axi_arlock (s_axi_arlock),
      .s_axi_arcache(s_axi_arcache),
      .s_axi_arprot (s_axi_arprot),
      .s_axi_rvalid (s_axi_rvalid),
      .s_axi_rready (s_axi_rready),
      .s_axi_rid    (s_axi_rid),
      .s_axi_rdata  (s_axi_rdata),
      .s_axi_rresp  (s_axi_rresp),
      .s_axi_rlast  (s_axi_rlast),
      .io_req_valid (io_req_valid),
      .io_req_ready (io_req_ready),
      .io_req_write (io_req_write),
      .io_req_la    (io_req_la),
      .io_req_tag   (io_req_tag),
      .io_req_strb  (io_req_strb),
      .io_req_data  (io_req_data),
      .io_cpl_valid (io_cpl_valid),
      .io_cpl_ready (io_cpl_ready),
      .io_cpl_tag   (io_cpl_tag),
      .io_cpl_write (io_cpl_write),
      .io_cpl_beat  (io_cpl_beat),
      .io_cpl_data  (io_cpl_data),
      .io_cpl_poison(io_cpl_poison)
  );

endmodule
