// ============================================================================
// tb_reset_x.v
// Known control outputs of the slice netlist after reset
// ============================================================================
`timescale 1ns / 1ps
`include "cvh_defs.vh"
`include "cvh_regs.vh"

module tb_reset_x;

  localparam RESET_CYCLES = 32;
  localparam RUN_CYCLES = 1000;
  localparam SLICE = 3;
  localparam ERR_W = `CVH_ERR_SLOTS * `CVH_ERR_REP_W;

  // ==========================================================================
  // Ports
  // ==========================================================================
  reg clk;
  reg rst_n;

  reg                                     s_req_valid;
  reg  [                `CVH_REQ_OP_W-1:0] s_req_opcode;
  reg  [                    `CVH_PA_W-1:0] s_req_addr;
  reg  [                  `CVH_CORE_W-1:0] s_req_src;
  reg  [                   `CVH_TXN_W-1:0] s_req_txn;
  reg                                     s_req_resv;
  reg  [                  `CVH_ATOP_W-1:0] s_req_atop;
  reg                                     s_req_atsize;
  reg  [                             63:0] s_req_operand;
  reg  [                             63:0] s_req_compare;
  reg                                     s_rsp_valid;
  reg  [               `CVH_RSP_SLOTS-1:0] s_rsp_slot_valid;
  reg  [`CVH_RSP_SLOTS*`CVH_RSP_OP_W-1:0] s_rsp_opcode;
  reg  [ `CVH_RSP_SLOTS*`CVH_HTID_W-1:0] s_rsp_htid;
  reg  [ `CVH_RSP_SLOTS*`CVH_CORE_W-1:0] s_rsp_src;
  reg                                     s_dat_valid;
  reg  [               `CVH_SDAT_OP_W-1:0] s_dat_opcode;
  reg  [                  `CVH_HTID_W-1:0] s_dat_htid;
  reg  [                  `CVH_CORE_W-1:0] s_dat_src;
  reg  [                    `CVH_PA_W-1:0] s_dat_addr;
  reg                                     s_dat_dirty;
  reg                                     s_dat_beat;
  reg  [                  `CVH_DATA_W-1:0] s_dat_data;
  reg                                     s_dat_poison;
  reg                                     m_snp_ready;
  reg                                     m_rsp_ready;
  reg                                     m_dat_ready;
  reg                                     m_axi_awready;
  reg                                     m_axi_wready;
  reg                                     m_axi_bvalid;
  reg  [                `CVH_AXI_ID_W-1:0] m_axi_bid;
  reg  [                              1:0] m_axi_bresp;
  reg                                     m_axi_arready;
  reg                                     m_axi_rvalid;
  reg  [                `CVH_AXI_ID_W-1:0] m_axi_rid;
  reg  [                  `CVH_DATA_W-1:0] m_axi_rdata;
  reg  [                              1:0] m_axi_rresp;
  reg                                     m_axi_rlast;
  reg                                     io_req_valid;
  reg                                     io_req_write;
  reg  [                    `CVH_LA_W-1:0] io_req_la;
  reg  [                `CVH_IO_TAG_W-1:0] io_req_tag;
  reg  [             `CVH_LINE_STRB_W-1:0] io_req_strb;
  reg  [                  `CVH_LINE_W-1:0] io_req_data;
  reg                                     io_cpl_ready;
  reg                                     ctrl_scrub_en;
  reg  [       `CVH_SCRUB_RATE_RATE_W-1:0] ctrl_scrub_rate;
  reg  [       `CVH_MEM_RETRY_COUNT_W-1:0] ctrl_mem_retry;
  reg                                     ctrl_timeout_en;
  reg  [         `CVH_TIMEOUT_LIMIT_W-1:0] ctrl_timeout_limit;
  reg                                     inj_arm;
  reg  [       `CVH_INJ_CTRL_TARGET_W-1:0] inj_target;
  reg                                     inj_double;
  reg                                     inj_repeat;
  reg                                     inj_random;
  reg  [        `CVH_INJ_INTERVAL_N_W-1:0] inj_interval;
  reg  [           `CVH_INJ_POS_BIT_W-1:0] inj_bit;
  reg  [          `CVH_INJ_POS_WORD_W-1:0] inj_word;

  wire                                    s_req_ready;
  wire [             `CVH_REQ_CLASSES-1:0] s_req_crd;
  wire                                    s_rsp_ready;
  wire                                    s_rsp_crd;
  wire                                    s_dat_ready;
  wire                                    s_dat_crd;
  wire                                    m_snp_valid;
  wire [                `CVH_SNP_OP_W-1:0] m_snp_opcode;
  wire [                    `CVH_PA_W-1:0] m_snp_addr;
  wire [                   `CVH_CORES-1:0] m_snp_targets;
  wire [                  `CVH_HTID_W-1:0] m_snp_htid;
  wire [                  `CVH_CORE_W-1:0] m_snp_fwd_core;
  wire [                   `CVH_TXN_W-1:0] m_snp_fwd_txn;
  wire                                    m_rsp_valid;
  wire [               `CVH_MRSP_OP_W-1:0] m_rsp_opcode;
  wire [                  `CVH_CORE_W-1:0] m_rsp_tgt;
  wire [                   `CVH_TXN_W-1:0] m_rsp_txn;
  wire [                  `CVH_HTID_W-1:0] m_rsp_htid;
  wire                                    m_rsp_dirty;
  wire [                 `CVH_CLASS_W-1:0] m_rsp_class;
  wire                                    m_dat_valid;
  wire [               `CVH_MDAT_OP_W-1:0] m_dat_opcode;
  wire [                  `CVH_CORE_W-1:0] m_dat_tgt;
  wire [                   `CVH_TXN_W-1:0] m_dat_txn;
  wire [                  `CVH_HTID_W-1:0] m_dat_htid;
  wire [                `CVH_GSTATE_W-1:0] m_dat_state;
  wire                                    m_dat_beat;
  wire [                  `CVH_DATA_W-1:0] m_dat_data;
  wire                                    m_dat_poison;
  wire                                    m_axi_awvalid;
  wire [                `CVH_AXI_ID_W-1:0] m_axi_awid;
  wire [                    `CVH_PA_W-1:0] m_axi_awaddr;
  wire [                              7:0] m_axi_awlen;
  wire [                              2:0] m_axi_awsize;
  wire [                              1:0] m_axi_awburst;
  wire                                    m_axi_wvalid;
  wire [                  `CVH_DATA_W-1:0] m_axi_wdata;
  wire [                  `CVH_STRB_W-1:0] m_axi_wstrb;
  wire                                    m_axi_wlast;
  wire                                    m_axi_wuser;
  wire                                    m_axi_bready;
  wire                                    m_axi_arvalid;
  wire [                `CVH_AXI_ID_W-1:0] m_axi_arid;
  wire [                    `CVH_PA_W-1:0] m_axi_araddr;
  wire [                              7:0] m_axi_arlen;
  wire [                              2:0] m_axi_arsize;
  wire [                              1:0] m_axi_arburst;
  wire                                    m_axi_rready;
  wire                                    io_req_ready;
  wire                                    io_cpl_valid;
  wire [                `CVH_IO_TAG_W-1:0] io_cpl_tag;
  wire                                    io_cpl_write;
  wire                                    io_cpl_beat;
  wire [                  `CVH_DATA_W-1:0] io_cpl_data;
  wire                                    io_cpl_poison;
  wire                                    inj_done;
  wire [                        ERR_W-1:0] err_reports;
  wire                                    status_recovering;
  wire                                    status_poison_all;
  wire [                              3:0] status_flt_used;

  cvh_slice_gl u_slice (
      .clk               (clk),
      .rst_n             (rst_n),
      .slice_id          (SLICE[`CVH_SLICE_W-1:0]),
      .s_req_valid       (s_req_valid),
      .s_req_ready       (s_req_ready),
      .s_req_opcode      (s_req_opcode),
      .s_req_addr        (s_req_addr),
      .s_req_src         (s_req_src),
      .s_req_txn         (s_req_txn),
      .s_req_resv        (s_req_resv),
      .s_req_atop        (s_req_atop),
      .s_req_atsize      (s_req_atsize),
      .s_req_operand     (s_req_operand),
      .s_req_compare     (s_req_compare),
      .s_req_crd         (s_req_crd),
      .s_rsp_valid       (s_rsp_valid),
      .s_rsp_ready       (s_rsp_ready),
      .s_rsp_slot_valid  (s_rsp_slot_valid),
      .s_rsp_opcode      (s_rsp_opcode),
      .s_rsp_htid        (s_rsp_htid),
      .s_rsp_src         (s_rsp_src),
      .s_rsp_crd         (s_rsp_crd),
      .s_dat_valid       (s_dat_valid),
      .s_dat_ready       (s_dat_ready),
      .s_dat_opcode      (s_dat_opcode),
      .s_dat_htid        (s_dat_htid),
      .s_dat_src         (s_dat_src),
      .s_dat_addr        (s_dat_addr),
      .s_dat_dirty       (s_dat_dirty),
      .s_dat_beat        (s_dat_beat),
      .s_dat_data        (s_dat_data),
      .s_dat_poison      (s_dat_poison),
      .s_dat_crd         (s_dat_crd),
      .m_snp_valid       (m_snp_valid),
      .m_snp_ready       (m_snp_ready),
      .m_snp_opcode      (m_snp_opcode),
      .m_snp_addr        (m_snp_addr),
      .m_snp_targets     (m_snp_targets),
      .m_snp_htid        (m_snp_htid),
      .m_snp_fwd_core    (m_snp_fwd_core),
      .m_snp_fwd_txn     (m_snp_fwd_txn),
      .m_rsp_valid       (m_rsp_valid),
      .m_rsp_ready       (m_rsp_ready),
      .m_rsp_opcode      (m_rsp_opcode),
      .m_rsp_tgt         (m_rsp_tgt),
      .m_rsp_txn         (m_rsp_txn),
      .m_rsp_htid        (m_rsp_htid),
      .m_rsp_dirty       (m_rsp_dirty),
      .m_rsp_class       (m_rsp_class),
      .m_dat_valid       (m_dat_valid),
      .m_dat_ready       (m_dat_ready),
      .m_dat_opcode      (m_dat_opcode),
      .m_dat_tgt         (m_dat_tgt),
      .m_dat_txn         (m_dat_txn),
      .m_dat_htid        (m_dat_htid),
      .m_dat_state       (m_dat_state),
      .m_dat_beat        (m_dat_beat),
      .m_dat_data        (m_dat_data),
      .m_dat_poison      (m_dat_poison),
      .m_axi_awvalid     (m_axi_awvalid),
      .m_axi_awready     (m_axi_awready),
      .m_axi_awid        (m_axi_awid),
      .m_axi_awaddr      (m_axi_awaddr),
      .m_axi_awlen       (m_axi_awlen),
      .m_axi_awsize      (m_axi_awsize),
      .m_axi_awburst     (m_axi_awburst),
      .m_axi_wvalid      (m_axi_wvalid),
      .m_axi_wready      (m_axi_wready),
      .m_axi_wdata       (m_axi_wdata),
      .m_axi_wstrb       (m_axi_wstrb),
      .m_axi_wlast       (m_axi_wlast),
      .m_axi_wuser       (m_axi_wuser),
      .m_axi_bvalid      (m_axi_bvalid),
      .m_axi_bready      (m_axi_bready),
      .m_axi_bid         (m_axi_bid),
      .m_axi_bresp       (m_axi_bresp),
      .m_axi_arvalid     (m_axi_arvalid),
      .m_axi_arready     (m_axi_arready),
      .m_axi_arid        (m_axi_arid),
      .m_axi_araddr      (m_axi_araddr),
      .m_axi_arlen       (m_axi_arlen),
      .m_axi_arsize      (m_axi_arsize),
      .m_axi_arburst     (m_axi_arburst),
      .m_axi_rvalid      (m_axi_rvalid),
      .m_axi_rready      (m_axi_rready),
      .m_axi_rid         (m_axi_rid),
      .m_axi_rdata       (m_axi_rdata),
      .m_axi_rresp       (m_axi_rresp),
      .m_axi_rlast       (m_axi_rlast),
      .io_req_valid      (io_req_valid),
      .io_req_ready      (io_req_ready),
      .io_req_write      (io_req_write),
      .io_req_la         (io_req_la),
      .io_req_tag        (io_req_tag),
      .io_req_strb       (io_req_strb),
      .io_req_data       (io_req_data),
      .io_cpl_valid      (io_cpl_valid),
      .io_cpl_ready      (io_cpl_ready),
      .io_cpl_tag        (io_cpl_tag),
      .io_cpl_write      (io_cpl_write),
      .io_cpl_beat       (io_cpl_beat),
      .io_cpl_data       (io_cpl_data),
      .io_cpl_poison     (io_cpl_poison),
      .ctrl_scrub_en     (ctrl_scrub_en),
      .ctrl_scrub_rate   (ctrl_scrub_rate),
      .ctrl_mem_retry    (ctrl_mem_retry),
      .ctrl_timeout_en   (ctrl_timeout_en),
      .ctrl_timeout_limit(ctrl_timeout_limit),
      .inj_arm           (inj_arm),
      .inj_target        (inj_target),
      .inj_double        (inj_double),
      .inj_repeat        (inj_repeat),
      .inj_random        (inj_random),
      .inj_interval      (inj_interval),
      .inj_bit           (inj_bit),
      .inj_word          (inj_word),
      .inj_done          (inj_done),
      .err_reports       (err_reports),
      .status_recovering (status_recovering),
      .status_poison_all (status_poison_all),
      .status_flt_used   (status_flt_used)
  );

  // ==========================================================================
  // Checked bits
  // ==========================================================================
  // Every handshake, credit, status and error-valid output. Payload fields
  // are qualified by these and are only counted.
  wire [`CVH_ERR_SLOTS-1:0] err_valid;

  genvar slot;
  generate
    for (slot = 0; slot < `CVH_ERR_SLOTS; slot = slot + 1) begin : g_err_valid
      assign err_valid[slot] = err_reports[slot*`CVH_ERR_REP_W+`CVH_ERR_REP_VALID];
    end
  endgenerate

  wire [ERR_W+`CVH_LINE_W:0] payload = {
    m_snp_opcode, m_snp_addr, m_snp_targets, m_snp_htid, m_snp_fwd_core, m_snp_fwd_txn,
    m_rsp_opcode, m_rsp_tgt, m_rsp_txn, m_rsp_htid, m_rsp_dirty, m_rsp_class,
    m_dat_opcode, m_dat_tgt, m_dat_txn, m_dat_htid, m_dat_state, m_dat_beat, m_dat_data,
    m_dat_poison, m_axi_awid, m_axi_awaddr, m_axi_awlen, m_axi_awsize, m_axi_awburst,
    m_axi_wdata, m_axi_wstrb, m_axi_wlast, m_axi_wuser, m_axi_arid, m_axi_araddr,
    m_axi_arlen, m_axi_arsize, m_axi_arburst, io_cpl_tag, io_cpl_write, io_cpl_beat,
    io_cpl_data, io_cpl_poison, err_reports
  };

  integer cycle;
  integer failures;
  integer checks;
  integer credits;
  integer payload_x;

  task check;
    input [8*24-1:0] name;
    input [63:0] value;
    input integer width;
    integer bit_index;
    begin
      for (bit_index = 0; bit_index < width; bit_index = bit_index + 1) begin
        checks = checks + 1;
        if (value[bit_index] !== 1'b0 && value[bit_index] !== 1'b1) begin
          if (failures < 20) begin
            $display("FAIL cycle %0d: %0s[%0d] is %b", cycle, name, bit_index, value[bit_index]);
          end
          failures = failures + 1;
        end
      end
    end
  endtask

  task check_all;
    integer bit_index;
    begin
      check("s_req_ready", s_req_ready, 1);
      check("s_req_crd", s_req_crd, `CVH_REQ_CLASSES);
      check("s_rsp_ready", s_rsp_ready, 1);
      check("s_rsp_crd", s_rsp_crd, 1);
      check("s_dat_ready", s_dat_ready, 1);
      check("s_dat_crd", s_dat_crd, 1);
      check("m_snp_valid", m_snp_valid, 1);
      check("m_rsp_valid", m_rsp_valid, 1);
      check("m_dat_valid", m_dat_valid, 1);
      check("m_axi_awvalid", m_axi_awvalid, 1);
      check("m_axi_wvalid", m_axi_wvalid, 1);
      check("m_axi_bready", m_axi_bready, 1);
      check("m_axi_arvalid", m_axi_arvalid, 1);
      check("m_axi_rready", m_axi_rready, 1);
      check("io_req_ready", io_req_ready, 1);
      check("io_cpl_valid", io_cpl_valid, 1);
      check("inj_done", inj_done, 1);
      check("err_reports valid", err_valid, `CVH_ERR_SLOTS);
      check("status_recovering", status_recovering, 1);
      check("status_poison_all", status_poison_all, 1);
      check("status_flt_used", status_flt_used, 4);
      payload_x = 0;
      for (bit_index = 0; bit_index <= ERR_W + `CVH_LINE_W; bit_index = bit_index + 1) begin
        if (payload[bit_index] !== 1'b0 && payload[bit_index] !== 1'b1) begin
          payload_x = payload_x + 1;
        end
      end
    end
  endtask

  // ==========================================================================
  // Stimulus
  // ==========================================================================
  initial begin
    clk = 1'b0;
    forever #1.302 clk = ~clk;
  end

  always @(posedge clk) begin
    if (rst_n && s_req_crd !== {`CVH_REQ_CLASSES{1'b0}}) begin
      credits = credits + 1;
    end
  end

  initial begin
    failures = 0;
    checks = 0;
    credits = 0;
    cycle = 0;

    // Valids low, sinks ready, payloads unknown
    rst_n = 1'b0;
    {s_req_valid, s_rsp_valid, s_dat_valid, m_axi_bvalid, m_axi_rvalid, io_req_valid} = 6'd0;
    s_rsp_slot_valid = {`CVH_RSP_SLOTS{1'b0}};
    {m_snp_ready, m_rsp_ready, m_dat_ready, m_axi_awready, m_axi_wready, m_axi_arready} = 6'h3f;
    io_cpl_ready = 1'b1;
    {s_req_opcode, s_req_addr, s_req_src, s_req_txn, s_req_resv, s_req_atop, s_req_atsize} = 'bx;
    {s_req_operand, s_req_compare} = 'bx;
    {s_rsp_opcode, s_rsp_htid, s_rsp_src} = 'bx;
    {s_dat_opcode, s_dat_htid, s_dat_src, s_dat_addr, s_dat_dirty, s_dat_beat} = 'bx;
    {s_dat_data, s_dat_poison} = 'bx;
    {m_axi_bid, m_axi_bresp, m_axi_rid, m_axi_rdata, m_axi_rresp, m_axi_rlast} = 'bx;
    {io_req_write, io_req_la, io_req_tag, io_req_strb, io_req_data} = 'bx;

    // Register block reset values
    ctrl_scrub_en = 1'b1;
    ctrl_scrub_rate = `CVH_SCRUB_RATE_RESET;
    ctrl_mem_retry = `CVH_MEM_RETRY_RESET;
    ctrl_timeout_en = 1'b1;
    ctrl_timeout_limit = `CVH_TIMEOUT_RESET;
    {inj_arm, inj_target, inj_double, inj_repeat, inj_random} = 'd0;
    inj_interval = `CVH_INJ_INTERVAL_RESET;
    inj_bit = 'd0;
    inj_word = 'd0;

    repeat (RESET_CYCLES) begin
      @(negedge clk);
      cycle = cycle + 1;
    end
    check_all;
    $display("end of reset: %0d payload output bits unknown", payload_x);

    rst_n = 1'b1;
    repeat (RUN_CYCLES) begin
      @(negedge clk);
      cycle = cycle + 1;
      check_all;
    end
    $display("after %0d cycles out of reset: %0d payload output bits unknown, %0d credit cycles",
             RUN_CYCLES, payload_x, credits);

    // Credits show that the snoop filter initialized and the slice runs
    if (credits == 0) begin
      $display("FAIL no request credit released within %0d cycles", RUN_CYCLES);
      failures = failures + 1;
    end
    if (failures == 0) begin
      $display("RESULT PASS %0d control bit checks, none unknown", checks);
    end else begin
      $display("RESULT FAIL %0d of %0d control bit checks unknown", failures, checks);
    end
    $finish;
  end

endmodule
