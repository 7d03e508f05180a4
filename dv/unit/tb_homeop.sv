// ============================================================================
// tb_homeop.sv
// Slice testbench of far atomics and I/O line operations
// ============================================================================
`include "cvh_defs.vh"

module tb_homeop;

  localparam SF_SETS = 256;
  localparam SET_W = $clog2(SF_SETS);
  localparam LA_W = `CVH_LA_W;
  localparam HOLDER = 3;
  localparam ASKER = 5;

  // ==========================================================================
  // Design under test
  // ==========================================================================
  logic                                   clk = 1'b0;
  logic                                   rst_n;

  logic                                   s_req_valid;
  wire                                    s_req_ready;
  logic [                `CVH_REQ_OP_W-1:0] s_req_opcode;
  logic [                    `CVH_PA_W-1:0] s_req_addr;
  logic [                  `CVH_CORE_W-1:0] s_req_src;
  logic [                   `CVH_TXN_W-1:0] s_req_txn;
  logic                                   s_req_atsize;
  logic [                  `CVH_ATOP_W-1:0] s_req_atop;
  logic [                             63:0] s_req_operand;
  logic [                             63:0] s_req_compare;
  wire  [             `CVH_REQ_CLASSES-1:0] s_req_crd;

  logic                                   s_rsp_valid;
  wire                                    s_rsp_ready;
  logic                                   m_rsp_ready;
  logic [               `CVH_RSP_SLOTS-1:0] s_rsp_slot_valid;
  logic [`CVH_RSP_SLOTS*`CVH_RSP_OP_W-1:0] s_rsp_opcode;
  logic [  `CVH_RSP_SLOTS*`CVH_HTID_W-1:0] s_rsp_htid;
  logic [  `CVH_RSP_SLOTS*`CVH_CORE_W-1:0] s_rsp_src;
  wire                                    s_rsp_crd;

  logic                                   s_dat_valid;
  wire                                    s_dat_ready;
  logic [               `CVH_SDAT_OP_W-1:0] s_dat_opcode;
  logic [                  `CVH_HTID_W-1:0] s_dat_htid;
  logic [                  `CVH_CORE_W-1:0] s_dat_src;
  logic [                    `CVH_PA_W-1:0] s_dat_addr;
  logic                                   s_dat_dirty;
  logic                                   s_dat_beat;
  logic [                  `CVH_DATA_W-1:0] s_dat_data;
  logic                                   s_dat_poison;
  wire                                    s_dat_crd;

  wire                                    m_snp_valid;
  wire  [                `CVH_SNP_OP_W-1:0] m_snp_opcode;
  wire  [                    `CVH_PA_W-1:0] m_snp_addr;
  wire  [                   `CVH_CORES-1:0] m_snp_targets;
  wire  [                  `CVH_HTID_W-1:0] m_snp_htid;
  wire  [                  `CVH_CORE_W-1:0] m_snp_fwd_core;
  wire  [                   `CVH_TXN_W-1:0] m_snp_fwd_txn;

  wire                                    m_rsp_valid;
  wire  [               `CVH_MRSP_OP_W-1:0] m_rsp_opcode;
  wire  [                  `CVH_CORE_W-1:0] m_rsp_tgt;
  wire  [                   `CVH_TXN_W-1:0] m_rsp_txn;
  wire  [                  `CVH_HTID_W-1:0] m_rsp_htid;
  wire                                    m_rsp_dirty;
  wire  [                 `CVH_CLASS_W-1:0] m_rsp_class;

  wire                                    m_dat_valid;
  logic                                   m_dat_ready;
  wire  [               `CVH_MDAT_OP_W-1:0] m_dat_opcode;
  wire  [                  `CVH_CORE_W-1:0] m_dat_tgt;
  wire  [                   `CVH_TXN_W-1:0] m_dat_txn;
  wire  [                  `CVH_HTID_W-1:0] m_dat_htid;
  wire  [                `CVH_GSTATE_W-1:0] m_dat_state;
  wire                                    m_dat_beat;
  wire  [                  `CVH_DATA_W-1:0] m_dat_data;
  wire                                    m_dat_poison;

  wire                                    m_axi_awvalid;
  wire  [                `CVH_AXI_ID_W-1:0] m_axi_awid;
  wire  [                    `CVH_PA_W-1:0] m_axi_awaddr;
  wire  [                              7:0] m_axi_awlen;
  wire  [                              2:0] m_axi_awsize;
  wire  [                              1:0] m_axi_awburst;
  wire                                    m_axi_wvalid;
  wire  [                  `CVH_DATA_W-1:0] m_axi_wdata;
  wire  [                  `CVH_STRB_W-1:0] m_axi_wstrb;
  wire                                    m_axi_wlast;
  wire                                    m_axi_wuser;
  logic                                   m_axi_bvalid;
  wire                                    m_axi_bready;
  logic [                `CVH_AXI_ID_W-1:0] m_axi_bid;
  wire                                    m_axi_arvalid;
  wire  [                `CVH_AXI_ID_W-1:0] m_axi_arid;
  wire  [                    `CVH_PA_W-1:0] m_axi_araddr;
  wire  [                              7:0] m_axi_arlen;
  wire  [                              2:0] m_axi_arsize;
  wire  [                              1:0] m_axi_arburst;
  logic                                   m_axi_rvalid;
  wire                                    m_axi_rready;
  logic [                `CVH_AXI_ID_W-1:0] m_axi_rid;
  logic [                  `CVH_DATA_W-1:0] m_axi_rdata;
  logic                                   m_axi_rlast;
  logic [                              1:0] m_axi_rresp;

  logic                                   io_req_valid;
  wire                                    io_req_ready;
  logic                                   io_req_write;
  logic [                        LA_W-1:0] io_req_la;
  logic [                `CVH_IO_TAG_W-1:0] io_req_tag;
  logic [             `CVH_LINE_STRB_W-1:0] io_req_strb;
  logic [                  `CVH_LINE_W-1:0] io_req_data;
  wire                                    io_cpl_valid;
  logic                                   io_cpl_ready;
  wire  [                `CVH_IO_TAG_W-1:0] io_cpl_tag;
  wire                                    io_cpl_write;
  wire                                    io_cpl_beat;
  wire  [                  `CVH_DATA_W-1:0] io_cpl_data;
  wire                                    io_cpl_poison;

  /* verilator lint_off PINCONNECTEMPTY */
  cvh_slice #(
      .SF_SETS  (SF_SETS),
      .MEM_READS(48)
  ) dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .slice_id               (3'd0),
      .s_req_valid            (s_req_valid),
      .s_req_ready            (s_req_ready),
      .s_req_opcode           (s_req_opcode),
      .s_req_addr             (s_req_addr),
      .s_req_src              (s_req_src),
      .s_req_txn              (s_req_txn),
      .s_req_resv             (1'b0),
      .s_req_atop             (s_req_atop),
      .s_req_atsize           (s_req_atsize),
      .s_req_operand          (s_req_operand),
      .s_req_compare          (s_req_compare),
      .s_req_crd              (s_req_crd),
      .s_rsp_valid            (s_rsp_valid),
      .s_rsp_ready            (s_rsp_ready),
      .s_rsp_slot_valid       (s_rsp_slot_valid),
      .s_rsp_opcode           (s_rsp_opcode),
      .s_rsp_htid             (s_rsp_htid),
      .s_rsp_src              (s_rsp_src),
      .s_rsp_crd              (s_rsp_crd),
      .s_dat_valid            (s_dat_valid),
      .s_dat_ready            (s_dat_ready),
      .s_dat_opcode           (s_dat_opcode),
      .s_dat_htid             (s_dat_htid),
      .s_dat_src              (s_dat_src),
      .s_dat_addr             (s_dat_addr),
      .s_dat_dirty            (s_dat_dirty),
      .s_dat_beat             (s_dat_beat),
      .s_dat_data             (s_dat_data),
      .s_dat_poison           (s_dat_poison),
      .s_dat_crd              (s_dat_crd),
      .m_snp_valid            (m_snp_valid),
      .m_snp_ready            (1'b1),
      .m_snp_opcode           (m_snp_opcode),
      .m_snp_addr             (m_snp_addr),
      .m_snp_targets          (m_snp_targets),
      .m_snp_htid             (m_snp_htid),
      .m_snp_fwd_core         (m_snp_fwd_core),
      .m_snp_fwd_txn          (m_snp_fwd_txn),
      .m_rsp_valid            (m_rsp_valid),
      .m_rsp_ready            (m_rsp_ready),
      .m_rsp_opcode           (m_rsp_opcode),
      .m_rsp_tgt              (m_rsp_tgt),
      .m_rsp_txn              (m_rsp_txn),
      .m_rsp_htid             (m_rsp_htid),
      .m_rsp_dirty            (m_rsp_dirty),
      .m_rsp_class            (m_rsp_class),
      .m_dat_valid            (m_dat_valid),
      .m_dat_ready            (m_dat_ready),
      .m_dat_opcode           (m_dat_opcode),
      .m_dat_tgt              (m_dat_tgt),
      .m_dat_txn              (m_dat_txn),
      .m_dat_htid             (m_dat_htid),
      .m_dat_state            (m_dat_state),
      .m_dat_beat             (m_dat_beat),
      .m_dat_data             (m_dat_data),
      .m_dat_poison           (m_dat_poison),
      .m_axi_awvalid          (m_axi_awvalid),
      .m_axi_awready          (1'b1),
      .m_axi_awid             (m_axi_awid),
      .m_axi_awaddr           (m_axi_awaddr),
      .m_axi_awlen            (m_axi_awlen),
      .m_axi_awsize           (m_axi_awsize),
      .m_axi_awburst          (m_axi_awburst),
      .m_axi_wvalid           (m_axi_wvalid),
      .m_axi_wready           (1'b1),
      .m_axi_wdata            (m_axi_wdata),
      .m_axi_wstrb            (m_axi_wstrb),
      .m_axi_wlast            (m_axi_wlast),
      .m_axi_wuser            (m_axi_wuser),
      .m_axi_bvalid           (m_axi_bvalid),
      .m_axi_bready           (m_axi_bready),
      .m_axi_bid              (m_axi_bid),
      .m_axi_bresp            (2'b00),
      .m_axi_arvalid          (m_axi_arvalid),
      .m_axi_arready          (1'b1),
      .m_axi_arid             (m_axi_arid),
      .m_axi_araddr           (m_axi_araddr),
      .m_axi_arlen            (m_axi_arlen),
      .m_axi_arsize           (m_axi_arsize),
      .m_axi_arburst          (m_axi_arburst),
      .m_axi_rvalid           (m_axi_rvalid),
      .m_axi_rready           (m_axi_rready),
      .m_axi_rid              (m_axi_rid),
      .m_axi_rdata            (m_axi_rdata),
      .m_axi_rresp            (m_axi_rresp),
      .m_axi_rlast            (m_axi_rlast),
      .io_req_valid           (io_req_valid),
      .io_req_ready           (io_req_ready),
      .io_req_write           (io_req_write),
      .io_req_la              (io_req_la),
      .io_req_tag             (io_req_tag),
      .io_req_strb            (io_req_strb),
      .io_req_data            (io_req_data),
      .io_cpl_valid           (io_cpl_valid),
      .io_cpl_ready           (io_cpl_ready),
      .io_cpl_tag             (io_cpl_tag),
      .io_cpl_write           (io_cpl_write),
      .io_cpl_beat            (io_cpl_beat),
      .io_cpl_data            (io_cpl_data),
      .io_cpl_poison          (io_cpl_poison),
      .ctrl_scrub_en          (1'b1),
      .ctrl_scrub_rate        (16'h0400),
      .ctrl_mem_retry         (4'd1),
      .ctrl_timeout_en        (1'b1),
      .ctrl_timeout_limit     (16'h0100),
      .inj_arm                (1'b0),
      .inj_target             (2'd3),
      .inj_double             (1'b0),
      .inj_repeat             (1'b0),
      .inj_random             (1'b0),
      .inj_interval           (16'h03e8),
      .inj_bit                ('0),
      .inj_word               ('0),
      .inj_done               (),
      .err_reports            (),
      .status_recovering      (),
      .status_poison_all      (),
      .status_flt_used        ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  always #5 clk = !clk;

  // ==========================================================================
  // Bookkeeping
  // ==========================================================================
  integer errors = 0;
  integer checks = 0;
  longint unsigned cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  task automatic fail(input string text);
    $display("ERROR cycle %0d: %s", cycle, text);
    errors = errors + 1;
  endtask

  task automatic check(input bit ok, input string text);
    checks = checks + 1;
    if (!ok) fail(text);
  endtask

  // Lines of slice 0: LA[2:0] is the fold of the upper groups
  function automatic logic [LA_W-1:0] line_of(input logic [LA_W-1:0] raw);
    logic [LA_W-1:0] la;
    logic [2:0] fold;
    la = raw;
    fold = 3'd0;
    for (int i = 0; i < 13; i++) fold = fold ^ la[3*i+3+:3];
    la[2:0] = fold;
    return la;
  endfunction

  // Busy-channel tests: CompData kept apart from AtomicData, and the cycles
  // of each line's last R beat and of the last home operation's completion
  bit split_comp_data = 1'b0;
  integer comp_beats = 0;
  logic [`CVH_HTID_W-1:0] ack_todo[$];
  longint unsigned atomic_data_cycle = 0;
  longint unsigned write_cpl_cycle = 0;
  longint unsigned r_last_cycle[logic [LA_W-1:0]];

  // ==========================================================================
  // Memory model, with poison per beat
  // ==========================================================================
  logic [`CVH_LINE_W-1:0] mem[logic [LA_W-1:0]];
  logic [1:0] mem_poison[logic [LA_W-1:0]];

  function automatic logic [`CVH_LINE_W-1:0] mem_line(input logic [LA_W-1:0] la);
    if (mem.exists(la)) return mem[la];
    return {8{la[31:0] ^ 32'h5a5a_0000, ~la[31:0]}};
  endfunction

  // About one line in four starts with a poisoned beat
  function automatic logic [1:0] mem_pois(input logic [LA_W-1:0] la);
    logic [2:0] hash;
    if (mem_poison.exists(la)) return mem_poison[la];
    hash = la[5:3] ^ la[8:6] ^ la[11:9] ^ la[14:12];
    return (hash == 3'd1) ? 2'b01 : (hash == 3'd6) ? 2'b10 : 2'b00;
  endfunction

  // Reads: one at a time, fixed latency
  typedef struct {
    logic [`CVH_AXI_ID_W-1:0] id;
    logic [LA_W-1:0] la;
    longint unsigned due;
  } read_t;
  read_t rd_queue[$];
  integer r_beat = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      m_axi_rvalid <= 1'b0;
      rd_queue.delete();
      r_beat = 0;
    end else begin
      if (m_axi_arvalid) begin
        check(m_axi_araddr[5:0] == 6'd0 && m_axi_arlen == 8'd1, "AR fields");
        rd_queue.push_back('{m_axi_arid, m_axi_araddr[`CVH_PA_W-1:6], cycle + 20});
      end
      if (m_axi_rvalid && m_axi_rready) begin
        if (r_beat == 1) begin
          r_last_cycle[rd_queue[0].la] = cycle;
          void'(rd_queue.pop_front());
          r_beat = 0;
        end else begin
          r_beat = 1;
        end
      end
      m_axi_rvalid <= 1'b0;
      if (rd_queue.size() > 0 && rd_queue[0].due <= cycle) begin
        m_axi_rvalid <= 1'b1;
        m_axi_rid    <= rd_queue[0].id;
        m_axi_rlast  <= (r_beat == 1);
        m_axi_rdata  <= mem_line(rd_queue[0].la)[r_beat*256+:256];
        m_axi_rresp  <= mem_pois(rd_queue[0].la)[r_beat] ? `CVH_AXI_RESP_SLVERR
                                                         : `CVH_AXI_RESP_OKAY;
      end
    end
  end

  // Writes: AW and W always accepted, B after a delay
  logic [LA_W-1:0] aw_queue[$];
  logic [`CVH_AXI_ID_W-1:0] awid_queue[$];
  logic [`CVH_LINE_W-1:0] w_line;
  logic [1:0] w_pois;
  integer w_beat = 0;
  typedef struct {
    logic [`CVH_AXI_ID_W-1:0] id;
    longint unsigned due;
  } bresp_t;
  bresp_t b_queue[$];
  integer writes_done = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      m_axi_bvalid <= 1'b0;
      w_beat = 0;
    end else begin
      if (m_axi_awvalid) begin
        aw_queue.push_back(m_axi_awaddr[`CVH_PA_W-1:6]);
        awid_queue.push_back(m_axi_awid);
      end
      if (m_axi_wvalid) begin
        w_line[w_beat*256+:256] = m_axi_wdata;
        w_pois[w_beat] = m_axi_wuser;
        if (m_axi_wlast) begin
          if (aw_queue.size() == 0) begin
            fail("W without AW");
          end else begin
            mem[aw_queue[0]] = w_line;
            mem_poison[aw_queue[0]] = w_pois;
            b_queue.push_back('{awid_queue[0], cycle + 15});
            void'(aw_queue.pop_front());
            void'(awid_queue.pop_front());
          end
          w_beat = 0;
        end else begin
          w_beat = 1;
        end
      end
      if (m_axi_bvalid && m_axi_bready) begin
        void'(b_queue.pop_front());
        writes_done = writes_done + 1;
      end
      m_axi_bvalid <= 1'b0;
      if (b_queue.size() > 0 && b_queue[0].due <= cycle && !(m_axi_bvalid && !m_axi_bready)) begin
        m_axi_bvalid <= 1'b1;
        m_axi_bid    <= b_queue[0].id;
      end
    end
  end

  // ==========================================================================
  // Credits
  // ==========================================================================
  integer req_crd[3];
  integer rsp_crd;
  integer dat_crd;

  always @(posedge clk) begin
    if (!rst_n) begin
      req_crd = '{0, 0, 0};
      rsp_crd = 0;
      dat_crd = 0;
    end else begin
      for (int c = 0; c < 3; c++) if (s_req_crd[c]) req_crd[c] = req_crd[c] + 1;
      if (s_rsp_crd) rsp_crd = rsp_crd + 1;
      if (s_dat_crd) dat_crd = dat_crd + 1;
    end
  end

  // ==========================================================================
  // Core model: one holder, and the cores whose copies were snooped
  // ==========================================================================
  logic [`CVH_LINE_W-1:0] held_line[logic [LA_W-1:0]];
  logic [1:0] held_poison[logic [LA_W-1:0]];

  typedef struct {
    logic [`CVH_SNP_OP_W-1:0] op;
    logic [LA_W-1:0] la;
    logic [`CVH_CORES-1:0] targets;
    logic [`CVH_HTID_W-1:0] htid;
  } snoop_t;
  snoop_t snp_log[$];

  bit verbose = 1'b0;

  // Idle cycles between the two beats of a SnpRespData
  integer snp_gap = 0;

  always @(posedge clk) begin
    if (verbose && rst_n) begin
      if (m_snp_valid) $display("%0d m_snp op %0d la %h tgt %h htid %h", cycle, m_snp_opcode, m_snp_addr[47:6], m_snp_targets, m_snp_htid);
      if (s_rsp_valid) $display("%0d s_rsp op %0d htid %h", cycle, s_rsp_opcode[1:0], s_rsp_htid[`CVH_HTID_W-1:0]);
      if (s_dat_valid) $display("%0d s_dat op %0d htid %h beat %0d", cycle, s_dat_opcode, s_dat_htid, s_dat_beat);
      if (m_rsp_valid) $display("%0d m_rsp op %0d tgt %0d htid %h", cycle, m_rsp_opcode, m_rsp_tgt, m_rsp_htid);
      if (m_dat_valid) $display("%0d m_dat op %0d tgt %0d beat %0d", cycle, m_dat_opcode, m_dat_tgt, m_dat_beat);
      if (s_req_valid) $display("%0d s_req op %0d la %h src %0d txn %0d", cycle, s_req_opcode, s_req_addr[47:6], s_req_src, s_req_txn);
      if (m_axi_arvalid) $display("%0d AR %h", cycle, m_axi_araddr[47:6]);
      if (m_axi_awvalid) $display("%0d AW %h", cycle, m_axi_awaddr[47:6]);
      if (dut.alloc_valid) $display("%0d alloc trk %0d class %0d op %0d la %h", cycle, dut.alloc_trk, dut.alloc_class, dut.alloc_opcode, dut.alloc_la);
      if (dut.rel_valid) $display("%0d release trk %0d", cycle, dut.rel_trk);
      if (dut.res_valid) $display("%0d result trk %0d", cycle, dut.res_trk);
      if (m_dat_valid) $display("%0d AtomicData txn %0d", cycle, m_dat_txn);
      if (dut.u_ingress.take_now) $display("%0d take class %0d alloc %0d retry %0d comp %0d", cycle, dut.u_ingress.take_idx, dut.u_ingress.take_alloc, dut.u_ingress.take_retry, dut.u_ingress.take_comp);
    end
  end

  always @(posedge clk) begin
    if (rst_n && m_snp_valid) begin
      snp_log.push_back('{m_snp_opcode, m_snp_addr[`CVH_PA_W-1:6], m_snp_targets, m_snp_htid});
    end
  end

  // Received responses
  typedef struct {
    logic [`CVH_MRSP_OP_W-1:0] op;
    logic [`CVH_CORE_W-1:0] tgt;
    logic [`CVH_TXN_W-1:0] txn;
    logic [`CVH_HTID_W-1:0] htid;
  } rsp_t;
  rsp_t rsp_log[$];

  typedef struct {
    logic op;
    logic [`CVH_CORE_W-1:0] tgt;
    logic [`CVH_TXN_W-1:0] txn;
    logic [`CVH_HTID_W-1:0] htid;
    logic beat;
    logic [`CVH_DATA_W-1:0] data;
    logic poison;
  } dat_t;
  dat_t dat_log[$];

  typedef struct {
    logic [`CVH_IO_TAG_W-1:0] tag;
    logic write;
    logic beat;
    logic [`CVH_DATA_W-1:0] data;
    logic poison;
  } cpl_t;
  cpl_t cpl_log[$];

  always @(posedge clk) begin
    if (rst_n) begin
      if (m_rsp_valid && m_rsp_ready) rsp_log.push_back('{m_rsp_opcode, m_rsp_tgt, m_rsp_txn, m_rsp_htid});
      if (m_dat_valid && m_dat_ready && split_comp_data
          && m_dat_opcode == `CVH_MDAT_COMP_DATA) begin
        comp_beats = comp_beats + 1;
        if (m_dat_beat) ack_todo.push_back(m_dat_htid);
      end else if (m_dat_valid && m_dat_ready) begin
        dat_log.push_back('{m_dat_opcode, m_dat_tgt, m_dat_txn, m_dat_htid, m_dat_beat,
                            m_dat_data, m_dat_poison});
        if (m_dat_opcode == `CVH_MDAT_ATOMIC) atomic_data_cycle = cycle;
      end
      if (io_cpl_valid && io_cpl_ready) begin
        cpl_log.push_back('{io_cpl_tag, io_cpl_write, io_cpl_beat, io_cpl_data, io_cpl_poison});
        if (io_cpl_write) write_cpl_cycle = cycle;
      end
    end
  end

  // ==========================================================================
  // Drivers
  // ==========================================================================
  task automatic send_req(input logic [3:0] opcode, input logic [LA_W-1:0] la,
                          input logic [5:0] offset, input logic [4:0] src, input logic [7:0] txn,
                          input logic [2:0] atop, input logic size, input logic [63:0] operand,
                          input logic [63:0] compare);
    integer c;
    c = (opcode == `CVH_REQ_ATOMIC) ? 2 : (opcode == `CVH_REQ_WRITE_BACK
                                           || opcode == `CVH_REQ_EVICT) ? 1 : 0;
    // Stimulus changes on the falling edge, away from the sampling edge
    @(negedge clk);
    while (req_crd[c] == 0) @(negedge clk);
    req_crd[c] = req_crd[c] - 1;
    s_req_valid   = 1'b1;
    s_req_opcode  = opcode;
    s_req_addr    = {la, offset};
    s_req_src     = src;
    s_req_txn     = txn;
    s_req_atop    = atop;
    s_req_atsize  = size;
    s_req_operand = operand;
    s_req_compare = compare;
    @(negedge clk);
    s_req_valid = 1'b0;
  endtask

  task automatic send_rsp(input logic [1:0] opcode, input logic [`CVH_HTID_W-1:0] htid, input logic [4:0] src);
    @(negedge clk);
    while (rsp_crd == 0) @(negedge clk);
    rsp_crd = rsp_crd - 1;
    s_rsp_valid      = 1'b1;
    s_rsp_slot_valid = 2'b01;
    s_rsp_opcode     = {2'b00, opcode};
    s_rsp_htid       = {{`CVH_HTID_W{1'b0}}, htid};
    s_rsp_src        = {5'd0, src};
    @(negedge clk);
    s_rsp_valid = 1'b0;
  endtask

  task automatic send_snp_data(input logic [`CVH_HTID_W-1:0] htid, input logic [4:0] src,
                               input logic [LA_W-1:0] la, input logic dirty,
                               input logic [`CVH_LINE_W-1:0] line, input logic [1:0] poison);
    @(negedge clk);
    while (dat_crd == 0) @(negedge clk);
    dat_crd = dat_crd - 1;
    for (int b = 0; b < 2; b++) begin
      s_dat_valid  = 1'b1;
      s_dat_opcode = `CVH_SDAT_SNP_DATA;
      s_dat_htid   = htid;
      s_dat_src    = src;
      s_dat_addr   = {la, 6'd0};
      s_dat_dirty  = dirty;
      s_dat_beat   = b[0];
      s_dat_data   = line[b*256+:256];
      s_dat_poison = poison[b];
      @(negedge clk);
      if (b == 0 && snp_gap > 0) begin
        s_dat_valid = 1'b0;
        repeat (snp_gap) @(negedge clk);
      end
    end
    s_dat_valid = 1'b0;
  endtask

  // Snoop responder: the holder answers from its copy, others with SnpResp.
  // A test that answers its snoops itself sets manual_snoop.
  snoop_t snp_todo[$];
  bit manual_snoop = 1'b0;

  always @(posedge clk) begin
    if (rst_n && m_snp_valid) begin
      snp_todo.push_back('{m_snp_opcode, m_snp_addr[`CVH_PA_W-1:6], m_snp_targets, m_snp_htid});
    end
  end

  initial begin
    forever begin
      @(posedge clk);
      if (snp_todo.size() > 0 && !manual_snoop) begin
        snoop_t next;
        next = snp_todo.pop_front();
        answer(next.op, next.la, next.targets, next.htid);
      end
    end
  end

  semaphore dat_lane = new(1);
  semaphore rsp_lane = new(1);

  task automatic answer(input logic [2:0] op, input logic [LA_W-1:0] la,
                        input logic [31:0] targets, input logic [`CVH_HTID_W-1:0] htid);
    repeat (3) @(posedge clk);
    for (int core = 0; core < 32; core++) begin
      if (targets[core]) begin
        if (core == HOLDER && held_line.exists(la) && op != `CVH_SNP_INVALIDATE) begin
          logic [`CVH_LINE_W-1:0] line;
          logic [1:0] pois;
          line = held_line[la];
          pois = held_poison[la];
          if (op != `CVH_SNP_COPY) begin
            held_line.delete(la);
            held_poison.delete(la);
          end
          dat_lane.get(1);
          send_snp_data(htid, 5'(core), la, 1'b1, line, pois);
          dat_lane.put(1);
        end else begin
          if (core == HOLDER && held_line.exists(la)) begin
            held_line.delete(la);
            held_poison.delete(la);
          end
          rsp_lane.get(1);
          send_rsp(`CVH_RSP_SNP_RESP, htid, 5'(core));
          rsp_lane.put(1);
        end
      end
    end
  endtask

  // ==========================================================================
  // Reference operations
  // ==========================================================================
  function automatic logic [63:0] atomic_new(input logic [2:0] atop, input logic size,
                                             input logic [63:0] old, input logic [63:0] operand,
                                             input logic [63:0] compare);
    longint signed so, sp;
    logic [63:0] o, p, c, r;
    if (size) begin
      o = old; p = operand; c = compare;
      so = signed'(o); sp = signed'(p);
    end else begin
      o = {32'd0, old[31:0]}; p = {32'd0, operand[31:0]}; c = {32'd0, compare[31:0]};
      so = longint'(signed'(old[31:0])); sp = longint'(signed'(operand[31:0]));
    end
    case (atop)
      `CVH_ATOP_SWAP: r = p;
      `CVH_ATOP_ADD:  r = o + p;
      `CVH_ATOP_SMIN: r = (so < sp) ? o : p;
      `CVH_ATOP_SMAX: r = (so > sp) ? o : p;
      `CVH_ATOP_UMIN: r = (o < p) ? o : p;
      `CVH_ATOP_UMAX: r = (o > p) ? o : p;
      default:        r = (o == c) ? p : o;
    endcase
    return size ? r : {32'd0, r[31:0]};
  endfunction

  // Current value of a line: the holder's copy if any, else memory after
  // every queued write has drained
  function automatic logic [`CVH_LINE_W-1:0] line_now(input logic [LA_W-1:0] la);
    if (held_line.exists(la)) return held_line[la];
    return ref_line.exists(la) ? ref_line[la] : mem_line(la);
  endfunction

  logic [`CVH_LINE_W-1:0] ref_line[logic [LA_W-1:0]];
  logic [1:0] ref_poison[logic [LA_W-1:0]];

  function automatic logic [1:0] poison_now(input logic [LA_W-1:0] la);
    if (held_poison.exists(la)) return held_poison[la];
    return ref_poison.exists(la) ? ref_poison[la] : mem_pois(la);
  endfunction

  // One atomic, checked against the reference
  integer txn_next = 0;

  task automatic do_atomic(input logic [LA_W-1:0] la, input logic [2:0] atop, input logic size,
                           input logic [5:0] offset, input logic [63:0] operand,
                           input logic [63:0] compare);
    logic [`CVH_LINE_W-1:0] line;
    logic [1:0] pois;
    logic [63:0] old, word, result;
    logic operand_poisoned;
    logic [7:0] txn;
    integer wait_cycles;
    line = line_now(la);
    pois = poison_now(la);
    word = line[offset[5:3]*64+:64];
    old = size ? word : {32'd0, offset[2] ? word[63:32] : word[31:0]};
    operand_poisoned = pois[offset[5]];
    result = atomic_new(atop, size, old, operand, compare);
    if (!operand_poisoned) begin
      if (size) line[offset[5:3]*64+:64] = result;
      else line[offset*8+:32] = result[31:0];
    end
    txn = 8'(txn_next);
    txn_next = txn_next + 1;
    send_req(`CVH_REQ_ATOMIC, la, offset, ASKER, txn, atop, size, operand, compare);
    wait_cycles = 0;
    while (!dat_log.size() && wait_cycles < 3000) begin
      @(posedge clk);
      wait_cycles++;
    end
    if (dat_log.size() == 0) begin
      fail($sformatf("no AtomicData for line %h", la));
    end else begin
      dat_t d;
      d = dat_log.pop_front();
      check(d.op == `CVH_MDAT_ATOMIC && d.beat == 1'b0 && d.tgt == ASKER && d.txn == txn,
            $sformatf("AtomicData header op %0d beat %0d tgt %0d txn %0d", d.op, d.beat, d.tgt,
                      d.txn));
      check(d.poison == operand_poisoned, $sformatf("AtomicData poison %0d", d.poison));
      if (!operand_poisoned) begin
        check(d.data == {192'd0, old}, $sformatf(
              "line %h atop %0d size %0d ofs %0d: old value %h, expected %h", la, atop, size,
              offset, d.data[63:0], old));
      end
    end
    held_line.delete(la);
    held_poison.delete(la);
    ref_line[la] = line;
    ref_poison[la] = pois;
  endtask

  // One I/O operation, checked against the reference
  task automatic do_io(input logic write, input logic [LA_W-1:0] la, input logic [63:0] strb,
                       input logic [`CVH_LINE_W-1:0] data, input logic [5:0] tag);
    logic [`CVH_LINE_W-1:0] line;
    logic [1:0] pois;
    integer wait_cycles;
    line = line_now(la);
    pois = poison_now(la);
    @(negedge clk);
    io_req_valid = 1'b1;
    io_req_write = write;
    io_req_la    = la;
    io_req_tag   = tag;
    io_req_strb  = strb;
    io_req_data  = data;
    while (!io_req_ready) @(negedge clk);
    @(negedge clk);
    io_req_valid = 1'b0;
    wait_cycles = 0;
    while (cpl_log.size() < (write ? 1 : 2) && wait_cycles < 3000) begin
      @(posedge clk);
      wait_cycles++;
    end
    if (cpl_log.size() < (write ? 1 : 2)) begin
      fail($sformatf("no completion for tag %0d", tag));
      return;
    end
    if (write) begin
      cpl_t c;
      c = cpl_log.pop_front();
      check(c.write && c.tag == tag, $sformatf("write completion tag %0d write %0d", c.tag, c.write));
      for (int i = 0; i < 64; i++) if (strb[i]) line[i*8+:8] = data[i*8+:8];
      for (int b = 0; b < 2; b++) if (&strb[b*32+:32]) pois[b] = 1'b0;
      held_line.delete(la);
      held_poison.delete(la);
      ref_line[la] = line;
      ref_poison[la] = pois;
    end else begin
      for (int b = 0; b < 2; b++) begin
        cpl_t c;
        c = cpl_log.pop_front();
        check(!c.write && c.tag == tag && c.beat == b[0],
              $sformatf("read completion tag %0d beat %0d", c.tag, c.beat));
        check(c.poison == pois[b], $sformatf("read completion beat %0d poison %0d", b, c.poison));
        check(c.data == line[b*256+:256], $sformatf("read data line %h beat %0d", la, b));
      end
    end
  endtask

  // Exclusive read by the holder, which then stores into its copy
  task automatic take_unique(input logic [LA_W-1:0] la, input logic [1:0] poison);
    logic [`CVH_LINE_W-1:0] line;
    integer wait_cycles;
    logic [`CVH_HTID_W-1:0] htid;
    send_req(`CVH_REQ_READ_UNIQUE, la, 6'd0, HOLDER, 8'hf0, 3'd0, 1'b0, 64'd0, 64'd0);
    wait_cycles = 0;
    while (dat_log.size() < 2 && wait_cycles < 3000) begin
      @(posedge clk);
      wait_cycles++;
    end
    if (dat_log.size() < 2) begin
      fail("no CompData for ReadUnique");
      return;
    end
    line = line_now(la);
    for (int b = 0; b < 2; b++) begin
      dat_t d;
      d = dat_log.pop_front();
      htid = d.htid;
      check(d.op == `CVH_MDAT_COMP_DATA && d.data == line[b*256+:256], "ReadUnique CompData");
    end
    rsp_log.delete();
    send_rsp(`CVH_RSP_COMP_ACK, htid, HOLDER);
    line[63:0] = line[63:0] ^ 64'h1234_5678_9abc_def0;
    held_line[la] = line;
    held_poison[la] = poison;
    repeat (10) @(posedge clk);
  endtask

  // WriteData of the holder's copy to victim entry htid
  task automatic send_write_data(input logic [`CVH_HTID_W-1:0] htid, input logic [LA_W-1:0] la,
                                 input logic [`CVH_LINE_W-1:0] line, input logic [1:0] poison);
    @(negedge clk);
    while (dat_crd == 0) @(negedge clk);
    dat_crd = dat_crd - 1;
    for (int b = 0; b < 2; b++) begin
      s_dat_valid  = 1'b1;
      s_dat_opcode = `CVH_SDAT_WRITE_DATA;
      s_dat_htid   = htid;
      s_dat_src    = HOLDER;
      s_dat_addr   = {la, 6'd0};
      s_dat_dirty  = 1'b1;
      s_dat_beat   = b[0];
      s_dat_data   = line[b*256+:256];
      s_dat_poison = poison[b];
      @(negedge clk);
    end
    s_dat_valid = 1'b0;
  endtask

  // A WriteBack's WriteDataGo is held in the egress output register while an
  // atomic to a line in I becomes ready to copy. The victim entry the message
  // names must still take the WriteData once the message is accepted, so the
  // line written back reads back and reaches memory.
  task automatic run_wdgo_copy();
    logic [LA_W-1:0] la_wb, la_at;
    logic [`CVH_HTID_W-1:0] htid;
    logic [`CVH_LINE_W-1:0] line;
    logic [1:0] pois;
    integer wait_cycles;
    la_wb = line_of(42'h51_0000);
    la_at = line_of(42'h52_0000);
    take_unique(la_wb, 2'b00);
    line = held_line[la_wb];
    pois = held_poison[la_wb];

    // WriteDataGo stalled in the output register
    @(negedge clk);
    m_rsp_ready = 1'b0;
    send_req(`CVH_REQ_WRITE_BACK, la_wb, 6'd0, HOLDER, 8'he1, 3'd0, 1'b0, 64'd0, 64'd0);
    wait_cycles = 0;
    while (!(m_rsp_valid && m_rsp_opcode == `CVH_MRSP_WDATA_GO) && wait_cycles < 500) begin
      @(negedge clk);
      wait_cycles++;
    end
    check(m_rsp_valid && m_rsp_opcode == `CVH_MRSP_WDATA_GO && m_rsp_tgt == HOLDER,
          "no WriteDataGo for the WriteBack");

    // The atomic's copy becomes ready while the message waits
    fork
      do_atomic(la_at, `CVH_ATOP_ADD, 1'b1, 6'd8, 64'd3, 64'd0);
      begin
        repeat (200) @(negedge clk);
        htid = m_rsp_htid;
        check(m_rsp_valid && m_rsp_opcode == `CVH_MRSP_WDATA_GO && htid[7:6] == `CVH_HTID_VIC,
              $sformatf("WriteDataGo left the output register or names htid %h", htid));
        m_rsp_ready = 1'b1;
        @(negedge clk);
        send_write_data(htid, la_wb, line, pois);
      end
    join
    held_line.delete(la_wb);
    held_poison.delete(la_wb);
    ref_line[la_wb] = line;
    ref_poison[la_wb] = pois;

    // The written line is read back through a second atomic
    repeat (50) @(negedge clk);
    do_atomic(la_wb, `CVH_ATOP_ADD, 1'b1, 6'd16, 64'd5, 64'd0);
  endtask

  // ==========================================================================
  // Busy data channels
  // ==========================================================================
  // The specification's bound on a home operation on an unheld line, from the
  // last R beat of its read to AtomicData, applied here also to the I/O write
  // completion
  localparam HOP_BOUND = 48;
  localparam WB_LINES = 48;

  typedef struct {
    logic [`CVH_HTID_W-1:0] htid;
    logic [`CVH_TXN_W-1:0]  txn;
  } wdgo_t;
  wdgo_t wdgo_todo[$];
  bit collect_wdgo = 1'b0;
  logic [LA_W-1:0] wb_line[WB_LINES];
  longint unsigned burst_first = 0;
  longint unsigned burst_last = 0;

  always @(posedge clk) begin
    if (rst_n && collect_wdgo && m_rsp_valid && m_rsp_ready
        && m_rsp_opcode == `CVH_MRSP_WDATA_GO) begin
      wdgo_todo.push_back('{m_rsp_htid, m_rsp_txn});
    end
  end

  // WriteBacks of every line in wb_line, one a cycle while credits last
  task automatic send_writebacks();
    integer i;
    i = 0;
    @(negedge clk);
    while (i < WB_LINES) begin
      if (req_crd[1] > 0) begin
        req_crd[1]    = req_crd[1] - 1;
        s_req_valid   = 1'b1;
        s_req_opcode  = `CVH_REQ_WRITE_BACK;
        s_req_addr    = {wb_line[i], 6'd0};
        s_req_src     = HOLDER;
        s_req_txn     = 8'(i);
        s_req_atop    = '0;
        s_req_atsize  = 1'b0;
        s_req_operand = '0;
        s_req_compare = '0;
        i++;
      end else begin
        s_req_valid = 1'b0;
      end
      @(negedge clk);
    end
    s_req_valid = 1'b0;
  endtask

  // WriteData of every collected WriteDataGo, back to back while credits last
  task automatic pump_write_data();
    dat_lane.get(1);
    burst_first = 0;
    @(negedge clk);
    while (wdgo_todo.size() > 0) begin
      if (dat_crd > 0) begin
        wdgo_t go;
        logic [LA_W-1:0] la;
        go = wdgo_todo.pop_front();
        la = wb_line[int'(go.txn)];
        dat_crd = dat_crd - 1;
        if (burst_first == 0) burst_first = cycle;
        for (int b = 0; b < 2; b++) begin
          s_dat_valid  = 1'b1;
          s_dat_opcode = `CVH_SDAT_WRITE_DATA;
          s_dat_htid   = go.htid;
          s_dat_src    = HOLDER;
          s_dat_addr   = {la, 6'd0};
          s_dat_dirty  = 1'b1;
          s_dat_beat   = b[0];
          s_dat_data   = held_line[la][b*256+:256];
          s_dat_poison = held_poison[la][b];
          @(negedge clk);
        end
        ref_line[la] = held_line[la];
        ref_poison[la] = held_poison[la];
        held_line.delete(la);
        held_poison.delete(la);
      end else begin
        s_dat_valid = 1'b0;
        @(negedge clk);
      end
    end
    s_dat_valid = 1'b0;
    burst_last = cycle;
    dat_lane.put(1);
  endtask

  // Lines held dirty by the holder are written back, and their WriteData is
  // sent as one burst while an atomic or a partial I/O write to an unheld
  // line copies its result into a victim entry. The operation must complete
  // within the bound while the burst still runs.
  task automatic sdat_round(input integer kind, input integer round);
    logic [LA_W-1:0] la;
    longint unsigned done;
    integer wait_cycles;
    for (int i = 0; i < WB_LINES; i++) begin
      wb_line[i] = line_of(42'h100_0000 + 42'(round * 32'h1_0000) + 42'(i * 8));
      take_unique(wb_line[i], 2'($urandom_range(0, 3) == 0 ? 1 : 0));
    end

    // WriteDataGo of every WriteBack, held back
    wdgo_todo.delete();
    collect_wdgo = 1'b1;
    send_writebacks();
    wait_cycles = 0;
    while (wdgo_todo.size() < WB_LINES && wait_cycles < 2000) begin
      @(posedge clk);
      wait_cycles++;
    end
    collect_wdgo = 1'b0;
    check(wdgo_todo.size() == WB_LINES, $sformatf("%0d of %0d WriteDataGo", wdgo_todo.size(),
                                                  WB_LINES));

    // Line without a clean memory image picked
    la = line_of(42'h300_0000 + 42'(round * 8));
    while (mem_pois(la) != 2'b00) la = line_of(la + 42'd64);
    fork
      begin
        if (kind == 0) begin
          do_atomic(la, `CVH_ATOP_ADD, 1'b1, 6'd8, 64'd7, 64'd0);
        end else begin
          logic [`CVH_LINE_W-1:0] data;
          for (int w = 0; w < 16; w++) data[w*32+:32] = $urandom;
          do_io(1'b1, la, {32'hffff_0000, 32'h0000_ffff}, data, 6'(round));
        end
      end
      begin
        repeat (15) @(posedge clk);
        pump_write_data();
      end
    join

    done = (kind == 0) ? atomic_data_cycle : write_cpl_cycle;
    if (!r_last_cycle.exists(la)) begin
      fail($sformatf("round %0d: no memory read of line %h", round, la));
    end else begin
      $display("round %0d: %s to line %h done %0d cycles after its last R beat (WriteData burst cycles %0d to %0d, R beat at %0d)",
               round, (kind == 0) ? "atomic" : "partial I/O write", la,
               done - r_last_cycle[la], burst_first, burst_last, r_last_cycle[la]);
      // The burst must still run when the copy is written, 13 cycles after the
      // R beat on an idle slice
      check(burst_first <= r_last_cycle[la] && burst_last > r_last_cycle[la] + 20,
            $sformatf("round %0d: the WriteData burst did not cover the operation", round));
      check(done - r_last_cycle[la] <= HOP_BOUND,
            $sformatf("round %0d: %0d cycles from the last R beat, bound %0d", round,
                      done - r_last_cycle[la], HOP_BOUND));
    end
    repeat (100) @(posedge clk);
  endtask

  task automatic run_sdat_busy();
    sdat_round(0, 0);
    sdat_round(1, 1);
    sdat_round(0, 2);
    sdat_round(1, 3);
  endtask

  // CompAcks of the busy-m_dat test, two a transfer
  typedef struct {
    logic [`CVH_HTID_W-1:0] htid;
    logic [`CVH_CORE_W-1:0] src;
  } ack_t;
  ack_t acks_due[$];

  logic [`CVH_CORE_W-1:0] reader_of[logic [`CVH_HTID_W-1:0]];

  always @(posedge clk) begin
    if (rst_n && split_comp_data && m_dat_valid && m_dat_ready
        && m_dat_opcode == `CVH_MDAT_COMP_DATA
        && !m_dat_beat) begin
      reader_of[m_dat_htid] = m_dat_tgt;
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      while (ack_todo.size() > 0) begin
        logic [`CVH_HTID_W-1:0] htid;
        htid = ack_todo.pop_front();
        acks_due.push_back('{htid, reader_of[htid]});
      end
    end
  end

  task automatic send_acks(input integer total);
    integer sent;
    sent = 0;
    rsp_lane.get(1);
    @(negedge clk);
    while (sent < total) begin
      if (acks_due.size() > 0 && rsp_crd > 0) begin
        ack_t first;
        rsp_crd = rsp_crd - 1;
        first = acks_due.pop_front();
        s_rsp_valid      = 1'b1;
        s_rsp_slot_valid = 2'b01;
        s_rsp_opcode     = {2{`CVH_RSP_COMP_ACK}};
        s_rsp_htid       = {2{first.htid}};
        s_rsp_src        = {2{first.src}};
        sent++;
        if (acks_due.size() > 0) begin
          ack_t second;
          second = acks_due.pop_front();
          s_rsp_slot_valid = 2'b11;
          s_rsp_htid[`CVH_HTID_W+:`CVH_HTID_W] = second.htid;
          s_rsp_src[`CVH_CORE_W+:`CVH_CORE_W]  = second.src;
          sent++;
        end
      end else begin
        s_rsp_valid = 1'b0;
      end
      @(negedge clk);
    end
    s_rsp_valid = 1'b0;
    rsp_lane.put(1);
  endtask

  // ReadShared from cores 8 to 31 to unheld lines, one a cycle while credits
  // last, with a far atomic to an unheld line in place of every 64th read
  typedef struct {
    logic [LA_W-1:0] la;
    logic [63:0] old;
    longint unsigned comp_at_r_last;
  } busy_atomic_t;
  busy_atomic_t busy_atomics[$];

  task automatic send_reads(input integer count);
    integer i;
    integer atomics;
    i = 0;
    atomics = 0;
    @(negedge clk);
    while (i < count) begin
      if (i % 64 == 32 && atomics == i / 64 && req_crd[2] > 0) begin
        logic [LA_W-1:0] la;
        logic [`CVH_LINE_W-1:0] line;
        logic [63:0] old;
        la = line_of(42'h500_0000 + 42'(atomics * 8));
        while (mem_pois(la) != 2'b00) la = line_of(la + 42'd64);
        line = line_now(la);
        old = line[64+:64];
        line[64+:64] = old + 64'd7;
        ref_line[la] = line;
        ref_poison[la] = 2'b00;
        busy_atomics.push_back('{la, old, 0});
        req_crd[2]    = req_crd[2] - 1;
        s_req_valid   = 1'b1;
        s_req_opcode  = `CVH_REQ_ATOMIC;
        s_req_addr    = {la, 6'd8};
        s_req_src     = ASKER;
        s_req_txn     = 8'(atomics);
        s_req_atop    = `CVH_ATOP_ADD;
        s_req_atsize  = 1'b1;
        s_req_operand = 64'd7;
        s_req_compare = '0;
        atomics++;
      end else if (req_crd[0] > 0) begin
        req_crd[0]    = req_crd[0] - 1;
        s_req_valid   = 1'b1;
        s_req_opcode  = `CVH_REQ_READ_SHARED;
        s_req_addr    = {line_of(42'h400_0000 + 42'(i * 8)), 6'd0};
        s_req_src     = 5'(8 + i % 24);
        s_req_txn     = 8'(i / 24);
        s_req_atop    = '0;
        s_req_atsize  = 1'b0;
        s_req_operand = '0;
        s_req_compare = '0;
        i++;
      end else begin
        s_req_valid = 1'b0;
      end
      @(negedge clk);
    end
    s_req_valid = 1'b0;
  endtask

  // AtomicData checked for value and for the bound from the atomic's last R
  // beat, which must fall while CompData still streams
  task automatic check_busy_atomics(input integer count, input integer reads);
    integer seen;
    integer wait_cycles;
    seen = 0;
    wait_cycles = 0;
    while (seen < count && wait_cycles < 20000) begin
      @(posedge clk);
      wait_cycles++;
      foreach (busy_atomics[k]) begin
        if (busy_atomics[k].comp_at_r_last == 0 && r_last_cycle.exists(busy_atomics[k].la)) begin
          busy_atomics[k].comp_at_r_last = comp_beats;
        end
      end
      if (dat_log.size() > 0) begin
        dat_t d;
        integer k;
        d = dat_log.pop_front();
        k = int'(d.txn);
        if (d.op != `CVH_MDAT_ATOMIC || k >= busy_atomics.size()) begin
          fail($sformatf("unexpected m_dat beat op %0d txn %0d", d.op, d.txn));
        end else begin
          longint unsigned latency;
          latency = atomic_data_cycle - r_last_cycle[busy_atomics[k].la];
          $display("atomic %0d: AtomicData %0d cycles after its last R beat, %0d CompData beats sent by then, %0d at the R beat",
                   k, latency, comp_beats, busy_atomics[k].comp_at_r_last);
          check(d.tgt == ASKER && !d.poison && d.data == {192'd0, busy_atomics[k].old},
                $sformatf("atomic %0d: old value %h, expected %h", k, d.data[63:0],
                          busy_atomics[k].old));
          check(comp_beats < 2 * reads,
                $sformatf("atomic %0d: CompData stream ended before its AtomicData", k));
          check(latency <= HOP_BOUND, $sformatf("atomic %0d: %0d cycles from the last R beat, bound %0d",
                                                k, latency, HOP_BOUND));
          seen++;
        end
      end
    end
    check(seen == count, $sformatf("%0d of %0d AtomicData", seen, count));
  endtask

  task automatic run_mdat_busy(input integer reads);
    integer wait_cycles;
    split_comp_data = 1'b1;
    fork
      send_reads(reads);
      send_acks(reads);
      check_busy_atomics(reads / 64, reads);
    join
    wait_cycles = 0;
    while (comp_beats < 2 * reads && wait_cycles < 5000) begin
      @(posedge clk);
      wait_cycles++;
    end
    check(comp_beats == 2 * reads, $sformatf("%0d of %0d CompData beats", comp_beats, 2 * reads));
  endtask

  // ==========================================================================
  // End of a far atomic
  // ==========================================================================
  localparam READER = 6;
  localparam LATE_READER = 7;

  integer alloc_count = 0;
  logic [$clog2(64)-1:0] last_alloc_trk;

  always @(posedge clk) begin
    if (rst_n && dut.alloc_valid) begin
      alloc_count = alloc_count + 1;
      last_alloc_trk = dut.alloc_trk;
    end
  end

  // Line without poison in memory, from a base
  function automatic logic [LA_W-1:0] clean_line(input logic [LA_W-1:0] base);
    logic [LA_W-1:0] la;
    la = line_of(base);
    while (mem_pois(la) != 2'b00) la = line_of(la + 42'd64);
    return la;
  endfunction

  // A ReadUnique served by SnpUniqueFwd leaves its tracker waiting for the
  // CompAck while the tracker takes new work. Atomics to unheld lines are
  // sent until one lands on that tracker. Its AtomicData quotes the same htid,
  // so it must wait for the CompAck and then go out.
  task automatic run_acking_atomic();
    logic [LA_W-1:0] la_fwd;
    logic [`CVH_HTID_W-1:0] htid;
    logic [5:0] acking_trk;
    longint unsigned ack_cycle;
    integer wait_cycles;
    bit landed;
    la_fwd = clean_line(42'h61_0000);
    take_unique(la_fwd, 2'b00);

    // Forwarded ReadUnique, answered by the holder with SnpRespFwded
    manual_snoop = 1'b1;
    snp_log.delete();
    send_req(`CVH_REQ_READ_UNIQUE, la_fwd, 6'd0, READER, 8'h21, 3'd0, 1'b0, 64'd0, 64'd0);
    wait_cycles = 0;
    while (snp_log.size() == 0 && wait_cycles < 500) begin
      @(posedge clk);
      wait_cycles++;
    end
    if (snp_log.size() == 0) begin
      fail("no snoop for the forwarded ReadUnique");
      return;
    end
    check(snp_log[0].op == `CVH_SNP_UNIQUE_FWD && snp_log[0].targets == (32'd1 << HOLDER),
          $sformatf("snoop op %0d targets %h, expected SnpUniqueFwd to the holder",
                    snp_log[0].op, snp_log[0].targets));
    htid = snp_log[0].htid;
    acking_trk = htid[5:0];
    send_rsp(`CVH_RSP_SNP_FWDED, htid, HOLDER);
    held_line.delete(la_fwd);
    held_poison.delete(la_fwd);
    snp_todo.delete();
    manual_snoop = 1'b0;
    repeat (20) @(posedge clk);
    check(dut.trk_acking[acking_trk], $sformatf("tracker %0d does not wait for its CompAck",
                                                acking_trk));

    // Atomics until one takes the waiting tracker
    landed = 1'b0;
    ack_cycle = 0;
    for (int i = 0; i < 70 && !landed; i++) begin
      integer allocs;
      allocs = alloc_count;
      fork
        do_atomic(clean_line(42'h62_0000 + 42'(i * 8)), `CVH_ATOP_ADD, 1'b1, 6'd8, 64'(i + 1),
                  64'd0);
        begin
          wait (alloc_count != allocs);
          if (last_alloc_trk == acking_trk) begin
            landed = 1'b1;
            repeat (300) @(posedge clk);
            ack_cycle = cycle;
            send_rsp(`CVH_RSP_COMP_ACK, htid, READER);
          end
        end
      join
    end
    check(landed, $sformatf("no atomic took tracker %0d", acking_trk));
    if (landed) begin
      $display("AtomicData on tracker %0d %0d cycles after the CompAck", acking_trk,
               longint'(atomic_data_cycle) - longint'(ack_cycle));
      check(atomic_data_cycle > ack_cycle, "AtomicData went out before the CompAck it waits for");
    end
  endtask

  // With m_dat_ready low, an atomic to a line in I waits at m_dat while a
  // ReadUnique to the line arrives. The ReadUnique may be answered only after
  // the AtomicData handshake, and then with the atomic's result.
  longint unsigned reader_first_cycle = 0;

  always @(posedge clk) begin
    if (rst_n && reader_first_cycle == 0
        && ((m_rsp_valid && m_rsp_ready && m_rsp_tgt == LATE_READER)
            || (m_dat_valid && m_dat_ready && m_dat_tgt == LATE_READER)
            || (m_snp_valid && m_snp_targets[LATE_READER]))) begin
      reader_first_cycle = cycle;
    end
  end

  task automatic run_mdat_hold();
    logic [LA_W-1:0] la;
    logic [`CVH_LINE_W-1:0] line;
    logic [`CVH_HTID_W-1:0] htid;
    longint unsigned start;
    integer wait_cycles;
    la = clean_line(42'h71_0000);
    rsp_log.delete();
    @(negedge clk);
    m_dat_ready = 1'b0;
    start = cycle;
    fork
      do_atomic(la, `CVH_ATOP_ADD, 1'b1, 6'd16, 64'd9, 64'd0);
      begin
        repeat (150) @(posedge clk);
        send_req(`CVH_REQ_READ_UNIQUE, la, 6'd0, LATE_READER, 8'h31, 3'd0, 1'b0, 64'd0, 64'd0);
        while (cycle < start + 600) @(negedge clk);
        m_dat_ready = 1'b1;
      end
    join

    // CompData of the ReadUnique carries the atomic's result
    wait_cycles = 0;
    while (dat_log.size() < 2 && wait_cycles < 1000) begin
      @(posedge clk);
      wait_cycles++;
    end
    check(reader_first_cycle > atomic_data_cycle,
          $sformatf("ReadUnique answered in cycle %0d, AtomicData accepted in cycle %0d",
                    reader_first_cycle, atomic_data_cycle));
    if (dat_log.size() < 2) begin
      fail("no CompData for the later ReadUnique");
      return;
    end
    line = line_now(la);
    for (int b = 0; b < 2; b++) begin
      dat_t d;
      d = dat_log.pop_front();
      htid = d.htid;
      check(d.op == `CVH_MDAT_COMP_DATA && d.tgt == LATE_READER && d.beat == b[0]
            && d.data == line[b*256+:256], $sformatf("later ReadUnique CompData beat %0d", b));
    end
    send_rsp(`CVH_RSP_COMP_ACK, htid, LATE_READER);
    repeat (20) @(posedge clk);
    rsp_log.delete();
  endtask

  // ==========================================================================
  // Tests
  // ==========================================================================
  string test_name;
  integer seed;
  integer length;

  function automatic logic [LA_W-1:0] pick_line(input integer range);
    return line_of({10'd0, 24'($urandom_range(0, range - 1)), 8'd0} + 42'h40_0000);
  endfunction

  function automatic logic [5:0] pick_offset(input logic size);
    logic [5:0] offset;
    offset = 6'($urandom);
    return size ? {offset[5:3], 3'd0} : {offset[5:2], 2'd0};
  endfunction

  task automatic run_atomics(input integer count, input integer range);
    for (int i = 0; i < count; i++) begin
      logic size;
      logic [LA_W-1:0] la;
      logic [63:0] operand, compare;
      logic [2:0] atop;
      logic [5:0] offset;
      la = pick_line(range);
      size = 1'($urandom);
      atop = 3'($urandom_range(0, 6));
      offset = pick_offset(size);
      operand = {$urandom, $urandom};
      compare = {$urandom, $urandom};
      // A CAS that should succeed now and then
      if (atop == `CVH_ATOP_CAS && $urandom_range(0, 1)) begin
        logic [63:0] word;
        word = line_now(la)[offset[5:3]*64+:64];
        compare = size ? word : {32'd0, offset[2] ? word[63:32] : word[31:0]};
      end
      do_atomic(la, atop, size, offset, operand, compare);
    end
  endtask

  task automatic run_io(input integer count, input integer range);
    for (int i = 0; i < count; i++) begin
      logic write;
      logic [63:0] strb;
      logic [`CVH_LINE_W-1:0] data;
      logic [LA_W-1:0] la;
      la = pick_line(range);
      write = 1'($urandom);
      case ($urandom_range(0, 3))
        0: strb = '1;
        1: strb = {32'hffff_ffff, 32'($urandom)};
        2: strb = {32'($urandom), 32'hffff_ffff};
        default: strb = {$urandom, $urandom};
      endcase
      for (int w = 0; w < 16; w++) data[w*32+:32] = $urandom;
      do_io(write, la, strb, data, 6'(i));
    end
  endtask

  // Lines held by a core, snooped by atomics and I/O operations
  task automatic run_snooped(input integer count);
    for (int i = 0; i < count; i++) begin
      logic [LA_W-1:0] la;
      logic [1:0] poison;
      integer kind;
      la = pick_line(4096);
      poison = ($urandom_range(0, 3) == 0) ? 2'($urandom_range(1, 3)) : 2'b00;
      take_unique(la, poison);
      kind = $urandom_range(0, 3);
      snp_log.delete();
      case (kind)
        0: begin
          logic size;
          size = 1'($urandom);
          do_atomic(la, 3'($urandom_range(0, 6)), size, pick_offset(size), {$urandom, $urandom},
                    {$urandom, $urandom});
        end
        1: do_io(1'b0, la, '0, '0, 6'(i));
        2: do_io(1'b1, la, '1, {16{$urandom}}, 6'(i));
        default: do_io(1'b1, la, $urandom_range(0, 1) ? {32'hffff_ffff, $urandom}
                                                       : {$urandom, 32'hffff_ffff},
                       {16{$urandom}}, 6'(i));
      endcase
      // The snoop that each operation sends to a U holder
      if (snp_log.size() == 0) begin
        fail("no snoop sent for a held line");
      end else begin
        logic [2:0] expected;
        expected = (kind == 1) ? `CVH_SNP_COPY : (kind == 2) ? `CVH_SNP_INVALIDATE : `CVH_SNP_UNIQUE;
        check(snp_log[0].op == expected && snp_log[0].targets == (32'd1 << HOLDER)
              && snp_log[0].la == la, $sformatf("snoop op %0d targets %h for kind %0d",
                                                snp_log[0].op, snp_log[0].targets, kind));
      end
      // An I/O read leaves the holder's copy in place; drop it for the next line
      if (held_line.exists(la)) begin
        do_atomic(la, `CVH_ATOP_ADD, 1'b1, 6'd0, 64'd1, 64'd0);
      end
    end
  endtask

  // I/O operations and atomics in flight together, on separate line sets,
  // with several operations queued on each line. Expected values are taken in
  // acceptance order and matched to completions by tag or transaction.
  logic [`CVH_LINE_W-1:0] io_expect_data[int];
  logic [1:0] io_expect_poison[int];
  bit io_expect_write[int];
  logic [63:0] at_expect[int];
  bit at_expect_poison[int];
  integer mix_done = 0;

  task automatic mix_io(input integer count);
    for (int i = 0; i < count; i++) begin
      logic [LA_W-1:0] la;
      logic [63:0] strb;
      logic [`CVH_LINE_W-1:0] data, line;
      logic [1:0] pois;
      logic write;
      integer tag;
      tag = i % 16;
      while (io_expect_write.exists(tag)) @(posedge clk);
      la = line_of(42'h80_0000 + 42'($urandom_range(0, 3) * 8));
      write = 1'($urandom);
      strb = ($urandom_range(0, 1) == 0) ? '1 : {$urandom, $urandom};
      for (int w = 0; w < 16; w++) data[w*32+:32] = $urandom;
      line = line_now(la);
      pois = poison_now(la);
      if (write) begin
        for (int b = 0; b < 64; b++) if (strb[b]) line[b*8+:8] = data[b*8+:8];
        for (int b = 0; b < 2; b++) if (&strb[b*32+:32]) pois[b] = 1'b0;
        ref_line[la] = line;
        ref_poison[la] = pois;
      end
      io_expect_write[tag] = write;
      io_expect_data[tag] = line;
      io_expect_poison[tag] = pois;
      @(negedge clk);
      io_req_valid = 1'b1;
      io_req_write = write;
      io_req_la    = la;
      io_req_tag   = 6'(tag);
      io_req_strb  = strb;
      io_req_data  = data;
      while (!io_req_ready) @(negedge clk);
      @(negedge clk);
      io_req_valid = 1'b0;
    end
  endtask

  task automatic mix_atomics(input integer count);
    for (int i = 0; i < count; i++) begin
      logic [LA_W-1:0] la;
      logic [`CVH_LINE_W-1:0] line;
      logic [63:0] operand, word, old, result;
      logic [5:0] offset;
      logic [2:0] atop;
      logic size;
      integer txn;
      // Few enough in flight that a tracker is always free, so none is retried
      txn = i % 64;
      while (at_expect.exists(txn) || at_expect.num() >= 8) @(posedge clk);
      la = line_of(42'hc0_0000 + 42'($urandom_range(0, 3) * 8));
      size = 1'($urandom);
      atop = 3'($urandom_range(0, 5));
      offset = pick_offset(size);
      operand = {$urandom, $urandom};
      line = line_now(la);
      word = line[offset[5:3]*64+:64];
      old = size ? word : {32'd0, offset[2] ? word[63:32] : word[31:0]};
      result = atomic_new(atop, size, old, operand, 64'd0);
      at_expect_poison[txn] = poison_now(la)[offset[5]];
      if (!at_expect_poison[txn]) begin
        if (size) line[offset[5:3]*64+:64] = result;
        else line[offset*8+:32] = result[31:0];
      end
      ref_line[la] = line;
      ref_poison[la] = poison_now(la);
      at_expect[txn] = old;
      if (verbose) $display("%0d atomic txn %0d la %h atop %0d size %0d ofs %0d old %h new %h", cycle, txn, la, atop, size, offset, old, result);
      send_req(`CVH_REQ_ATOMIC, la, offset, ASKER, 8'(txn), atop, size, operand, 64'd0);
    end
  endtask

  // Completion monitors for the mixed test
  always @(posedge clk) begin
    if (rst_n && test_name == "hop_mix") begin
      while (dat_log.size() > 0) begin
        dat_t d;
        d = dat_log.pop_front();
        if (!at_expect.exists(int'(d.txn))) begin
          fail($sformatf("AtomicData for txn %0d not outstanding", d.txn));
        end else begin
          check(d.op == `CVH_MDAT_ATOMIC && d.poison == at_expect_poison[int'(d.txn)]
                && (d.poison || d.data == {192'd0, at_expect[int'(d.txn)]}),
                $sformatf("AtomicData txn %0d: %h, expected %h", d.txn, d.data[63:0],
                          at_expect[int'(d.txn)]));
          at_expect.delete(int'(d.txn));
          mix_done = mix_done + 1;
        end
      end
      while (cpl_log.size() > 0) begin
        cpl_t c;
        c = cpl_log.pop_front();
        if (!io_expect_write.exists(int'(c.tag))) begin
          fail($sformatf("completion for tag %0d not outstanding", c.tag));
        end else begin
          check(c.write == io_expect_write[int'(c.tag)], $sformatf("completion kind of tag %0d",
                                                                c.tag));
          if (!c.write) begin
            check(c.data == io_expect_data[int'(c.tag)][c.beat*256+:256]
                  && c.poison == io_expect_poison[int'(c.tag)][c.beat],
                  $sformatf("read data of tag %0d beat %0d", c.tag, c.beat));
          end
          if (c.write || c.beat) begin
            io_expect_write.delete(int'(c.tag));
            mix_done = mix_done + 1;
          end
        end
      end
    end
  end

  task automatic run_mix(input integer count);
    rsp_log.delete();
    fork
      mix_io(count);
      mix_atomics(count);
    join
    repeat (3000) begin
      if (mix_done == 2 * count) break;
      @(posedge clk);
    end
    check(mix_done == 2 * count, $sformatf("%0d of %0d operations completed", mix_done,
                                           2 * count));
    check(rsp_log.size() == 0, $sformatf("%0d unexpected messages on m_rsp", rsp_log.size()));
  endtask

  // Every copied line reaches memory with its poison marks
  task automatic drain_and_compare();
    repeat (400) @(posedge clk);
    foreach (ref_line[la]) begin
      check(mem.exists(la) && mem[la] == ref_line[la], $sformatf("memory line %h", la));
      check(mem_pois(la) == ref_poison[la], $sformatf("memory poison of line %h", la));
    end
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "hop_atomic";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("length=%d", length)) length = 200;
    verbose = $test$plusargs("verbose");
    if (!$value$plusargs("snp_gap=%d", snp_gap)) snp_gap = 0;
    void'($urandom(seed));
    rst_n        = 1'b0;
    s_req_valid  = 1'b0;
    s_rsp_valid  = 1'b0;
    s_dat_valid  = 1'b0;
    io_req_valid = 1'b0;
    io_cpl_ready = 1'b1;
    m_rsp_ready  = 1'b1;
    m_dat_ready  = 1'b1;
    s_rsp_slot_valid = '0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    while (req_crd[2] == 0 || !io_req_ready) @(posedge clk);
    repeat (10) @(posedge clk);

    case (test_name)
      "hop_atomic": run_atomics(length, 8);
      "hop_io": run_io(length, 8);
      "hop_snoop": run_snooped(length / 4);
      "hop_snoop_gap": begin
        if (snp_gap == 0) snp_gap = 2;
        run_snooped(length / 4);
      end
      "hop_mix": run_mix(length);
      "hop_wdgo_copy": run_wdgo_copy();
      "hop_sdat_busy": run_sdat_busy();
      "hop_mdat_busy": run_mdat_busy(length);
      "hop_acking_atomic": run_acking_atomic();
      "hop_mdat_hold": run_mdat_hold();
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    drain_and_compare();

    $display("%0d checks, %0d errors", checks, errors);
    if (errors == 0 && checks > 0) $display("PASS %s seed=%0d", test_name, seed);
    else $display("FAIL %s seed=%0d", test_name, seed);
    $finish;
  end

  initial begin
    integer limit;
    if (!$value$plusargs("max_cycles=%d", limit)) limit = 60000;
    repeat (limit) @(posedge clk);
    $display("FAIL %s seed=%0d (time-out)", test_name, seed);
    $finish;
  end

endmodule
