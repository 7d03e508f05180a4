// ============================================================================
// cvh_mem.v
// Slice AXI4 master for line reads and victim writes
// ============================================================================
`include "cvh_defs.vh"
`include "cvh_regs.vh"

module cvh_mem #(
    parameter MEM_READS = 48,
    parameter TRACKERS  = 64,
    parameter VICTIMS   = 64
) (
    input  wire                          clk,
    input  wire                          rst_n,
    input  wire                          init_done,
    input  wire [`CVH_MEM_RETRY_COUNT_W-1:0] ctrl_mem_retry,
    // Read requests from the trackers
    input  wire [          TRACKERS-1:0] trk_rd_req,
    input  wire [TRACKERS*`CVH_LA_W-1:0] trk_la,
    output wire                          rd_issue_valid,
    output wire [        `CVH_TRK_W-1:0] rd_issue_trk,
    output wire                          rd_done_valid,
    output wire [        `CVH_TRK_W-1:0] rd_done_trk,
    // Victim hold query
    output wire [         `CVH_LA_W-1:0] hold_la,
    input  wire                          hold_hit,
    // Line buffer write
    output wire                          lb_wr_valid,
    output wire [          `CVH_TRK_W:0] lb_wr_row,
    output wire [       `CVH_DATA_W-1:0] lb_wr_data,
    output wire                          lb_wr_poison,
    // Write requests from the victim entries
    input  wire [           VICTIMS-1:0] vic_wr_req,
    input  wire [ VICTIMS*`CVH_LA_W-1:0] vic_la,
    output wire                          wr_issue_valid,
    output wire [        `CVH_VIC_W-1:0] wr_issue_vic,
    output wire                          wr_done_valid,
    output wire [        `CVH_VIC_W-1:0] wr_done_vic,
    output wire [                   1:0] wr_done_resp,
    output wire                          wr_done_retry,
    // Victim data read
    output wire                          vd_rd_valid,
    output wire [          `CVH_VIC_W:0] vd_rd_row,
    input  wire                          vd_rd_data_valid,
    input  wire [       `CVH_DATA_W-1:0] vd_rd_data,
    input  wire                          vd_rd_poison,
    output wire [         `CVH_LA_W-1:0] vd_rd_la,
    // Error reports and status
    output wire [     `CVH_ERR_REP_W-1:0] rd_err_report,
    output wire [     `CVH_ERR_REP_W-1:0] wr_err_report,
    output wire                          status_poison_all,
    output wire [                   3:0] status_flt_used,
    // AXI4 write address
    output wire                          m_axi_awvalid,
    input  wire                          m_axi_awready,
    output wire [     `CVH_AXI_ID_W-1:0] m_axi_awid,
    output wire [         `CVH_PA_W-1:0] m_axi_awaddr,
    output wire [                   7:0] m_axi_awlen,
    output wire [                   2:0] m_axi_awsize,
    output wire [                   1:0] m_axi_awburst,
    // AXI4 write data
    output wire                          m_axi_wvalid,
    input  wire                          m_axi_wready,
    output wire [       `CVH_DATA_W-1:0] m_axi_wdata,
    output wire [       `CVH_STRB_W-1:0] m_axi_wstrb,
    output wire                          m_axi_wlast,
    output wire                          m_axi_wuser,
    // AXI4 write response
    input  wire                          m_axi_bvalid,
    output wire                          m_axi_bready,
    input  wire [     `CVH_AXI_ID_W-1:0] m_axi_bid,
    input  wire [                   1:0] m_axi_bresp,
    // AXI4 read address
    output wire                          m_axi_arvalid,
    input  wire                          m_axi_arready,
    output wire [     `CVH_AXI_ID_W-1:0] m_axi_arid,
    output wire [         `CVH_PA_W-1:0] m_axi_araddr,
    output wire [                   7:0] m_axi_arlen,
    output wire [                   2:0] m_axi_arsize,
    output wire [                   1:0] m_axi_arburst,
    // AXI4 read data
    input  wire                          m_axi_rvalid,
    output wire                          m_axi_rready,
    input  wire [     `CVH_AXI_ID_W-1:0] m_axi_rid,
    input  wire [       `CVH_DATA_W-1:0] m_axi_rdata,
    input  wire [                   1:0] m_axi_rresp,
    input  wire                          m_axi_rlast
);

  localparam READS_W = $clog2(MEM_READS + 1);
  localparam W_DEPTH = 4;
  localparam W_CNT_W = $clog2(W_DEPTH + 1);
  localparam W_ENTRY_W = `CVH_DATA_W + 2;
  localparam TRK_W = `CVH_TRK_W;
  localparam VIC_W = `CVH_VIC_W;
  localparam LA_W = `CVH_LA_W;
  localparam RETRY_W = `CVH_MEM_RETRY_COUNT_W;
  // Attempts reach MEM_RETRY + 1, one more than the retry count can hold
  localparam ATT_W = RETRY_W + 1;
  localparam [ATT_W-1:0] ATT_ONE = {{(ATT_W - 1) {1'b0}}, 1'b1};
  localparam [TRACKERS-1:0] TRK_ONE = {{(TRACKERS - 1) {1'b0}}, 1'b1};
  localparam [VICTIMS-1:0] VIC_ONE = {{(VICTIMS - 1) {1'b0}}, 1'b1};

  // Report image above the valid bit {la, beat, way, htid_valid, htid, syndrome, unit, count, class}
  function automatic [`CVH_ERR_REP_W-1:1] report;
    input [`CVH_ERR_CLASS_W-1:0] class_code;
    input [`CVH_ERR_UNIT_W-1:0] unit;
    input [`CVH_HTID_W-1:0] htid;
    input [ATT_W-1:0] attempts;
    input [1:0] resp;
    input [LA_W-1:0] la;
    begin
      report = {
        la,
        1'b0,
        4'd0,
        1'b1,
        htid,
        attempts[ATT_W-1] ? 4'hF : attempts[3:0],
        2'b00,
        resp,
        unit,
        4'd1,
        class_code
      };
    end
  endfunction

  // ==========================================================================
  // Failed-line table
  // ==========================================================================
  wire            flt_look_hit;
  wire            flt_update_valid;
  wire            flt_update_fail;
  wire [LA_W-1:0] flt_update_la;
  wire            flt_present;
  wire            flt_full;
  wire            poison_all;
  wire [     3:0] flt_used;
  reg  [LA_W-1:0] chk_la_reg;

  cvh_mem_flt #(
      .LINES(8)
  ) u_flt (
      .clk           (clk),
      .rst_n         (rst_n),
      .look_la       (chk_la_reg),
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

  // ==========================================================================
  // Reads
  // ==========================================================================

  // --------------------------------------------------------------------------
  // Pick
  // --------------------------------------------------------------------------
  reg  [ TRACKERS-1:0] rd_busy_reg;
  reg  [ TRACKERS-1:0] rd_again_reg;
  wire [ TRACKERS-1:0] rd_grant;
  wire [    TRK_W-1:0] rd_grant_idx;
  wire                 rd_grant_valid;
  wire                 rd_pick;
  reg  [     LA_W-1:0] rd_grant_la;
  reg                  rd_rep_pend_reg;
  reg  [    TRK_W-1:0] rd_rep_trk_reg;

  // A read error report borrows the line mux for one cycle to fetch its address
  wire                 rd_steal = rd_rep_pend_reg;
  wire [ TRACKERS-1:0] rd_mux_sel = rd_steal ? (TRK_ONE << rd_rep_trk_reg) : rd_grant;

  cvh_rr_arb #(
      .N(TRACKERS)
  ) u_rd_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        ((trk_rd_req & ~rd_busy_reg) | rd_again_reg),
      .advance    (rd_pick),
      .grant_valid(rd_grant_valid),
      .grant      (rd_grant),
      .grant_idx  (rd_grant_idx)
  );

  always @* begin : b_rd_grant_la
    integer t;
    rd_grant_la = {LA_W{1'b0}};
    for (t = 0; t < TRACKERS; t = t + 1) begin
      rd_grant_la = rd_grant_la | ({LA_W{rd_mux_sel[t]}} & trk_la[t*LA_W+:LA_W]);
    end
  end

  // --------------------------------------------------------------------------
  // Hold and pool check
  // --------------------------------------------------------------------------
  reg                      chk_valid_reg;
  reg                      chk_again_reg;
  reg  [        TRK_W-1:0] chk_trk_reg;
  reg  [      READS_W-1:0] reads_reg;
  reg                      arvalid_reg;
  reg                      ar_again_reg;
  reg  [`CVH_AXI_ID_W-1:0] arid_reg;
  reg  [    `CVH_PA_W-1:0] araddr_reg;

  // A retry keeps its place in the pool and has passed the hold check before
  wire                     ar_free = !arvalid_reg || m_axi_arready;
  wire                     pool_free = (reads_reg < MEM_READS[READS_W-1:0]);
  wire                     chk_drop = chk_valid_reg && !chk_again_reg && hold_hit;
  wire                     chk_issue = chk_valid_reg && ar_free &&
                                       (chk_again_reg || (!hold_hit && pool_free));
  wire                     chk_free = !chk_valid_reg || chk_drop || chk_issue;

  assign rd_pick = rd_grant_valid && chk_free && !rd_steal;
  assign hold_la = chk_la_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      chk_valid_reg <= 1'b0;
    end else if (chk_free) begin
      chk_valid_reg <= rd_pick;
    end
  end

  always @(posedge clk) begin
    if (rd_pick) begin
      chk_again_reg <= |(rd_grant & rd_again_reg);
      chk_trk_reg   <= rd_grant_idx;
      chk_la_reg    <= rd_grant_la;
    end
  end

  // --------------------------------------------------------------------------
  // AR register
  // --------------------------------------------------------------------------
  reg               rd_issue_valid_reg;
  reg [TRK_W-1:0]   rd_issue_trk_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      arvalid_reg <= 1'b0;
    end else if (ar_free) begin
      arvalid_reg <= chk_issue;
    end
  end

  always @(posedge clk) begin
    if (chk_issue) begin
      ar_again_reg <= chk_again_reg;
      arid_reg     <= {`CVH_HTID_TRK, chk_trk_reg};
      araddr_reg   <= {chk_la_reg, {`CVH_LINE_OFS_W{1'b0}}};
    end
  end

  // The tracker hears of the first AR only
  always @(posedge clk) begin
    if (!rst_n) begin
      rd_issue_valid_reg <= 1'b0;
    end else begin
      rd_issue_valid_reg <= arvalid_reg && m_axi_arready && !ar_again_reg;
    end
  end

  always @(posedge clk) begin
    rd_issue_trk_reg <= arid_reg[TRK_W-1:0];
  end

  assign m_axi_arvalid  = arvalid_reg;
  assign m_axi_arid     = arid_reg;
  assign m_axi_araddr   = araddr_reg;
  assign m_axi_arlen    = `CVH_AXI_LINE_LEN;
  assign m_axi_arsize   = `CVH_AXI_LINE_SIZE;
  assign m_axi_arburst  = `CVH_AXI_BURST_INCR;
  assign rd_issue_valid = rd_issue_valid_reg;
  assign rd_issue_trk   = rd_issue_trk_reg;

  // --------------------------------------------------------------------------
  // Attempts and failed-line hits per read
  // --------------------------------------------------------------------------
  reg [ATT_W-1:0] rd_att_reg  [0:TRACKERS-1];
  reg [      1:0] rd_resp0_reg[0:TRACKERS-1];
  reg [TRACKERS-1:0] rd_flt_reg;

  always @(posedge clk) begin : b_rd_attempts
    integer t;
    for (t = 0; t < TRACKERS; t = t + 1) begin
      if (chk_issue && (chk_trk_reg == t[TRK_W-1:0])) begin
        rd_att_reg[t] <= chk_again_reg ? rd_att_reg[t] + ATT_ONE : ATT_ONE;
        rd_flt_reg[t] <= flt_look_hit;
      end
    end
  end

  // --------------------------------------------------------------------------
  // R beats into the line buffer
  // --------------------------------------------------------------------------
  reg                    rready_reg;
  reg                    lb_wr_valid_reg;
  reg  [      TRK_W:0]   lb_wr_row_reg;
  reg  [`CVH_DATA_W-1:0] lb_wr_data_reg;
  reg                    lb_wr_poison_reg;
  reg  [            1:0] lb_wr_resp_reg;
  reg                    rd_done_valid_reg;
  reg  [    TRK_W-1:0]   rd_done_trk_reg;

  wire                   r_to_trk = (m_axi_rid[TRK_W] == `CVH_HTID_TRK);
  wire                   r_take = m_axi_rvalid && rready_reg && r_to_trk;

  // An error beat, a line in the failed-line table and the slice poison flag
  // all poison the beat. A beat of an attempt that is retried is overwritten.
  wire                   r_poison = m_axi_rresp[1] || rd_flt_reg[m_axi_rid[TRK_W-1:0]] || poison_all;

  // Outcome of an attempt at its last beat
  wire [    TRK_W-1:0]   r1_trk = lb_wr_row_reg[TRK_W:1];
  wire                   r1_last = lb_wr_valid_reg && lb_wr_row_reg[0];
  wire [            1:0] r1_resp0 = rd_resp0_reg[r1_trk];
  wire [      ATT_W-1:0] r1_att = rd_att_reg[r1_trk];
  wire                   r1_err = r1_resp0[1] || lb_wr_resp_reg[1];
  wire                   r1_dec = (r1_resp0 == `CVH_AXI_RESP_DECERR) ||
                                  (lb_wr_resp_reg == `CVH_AXI_RESP_DECERR);
  wire                   r1_retry = r1_err && !r1_dec &&
                                    (r1_att <= {1'b0, ctrl_mem_retry});
  wire                   r1_report = r1_err ? !r1_retry : (r1_att != ATT_ONE);
  wire [            1:0] r1_worst = r1_dec ? `CVH_AXI_RESP_DECERR :
                                    r1_err ? `CVH_AXI_RESP_SLVERR : `CVH_AXI_RESP_OKAY;

  always @(posedge clk) begin
    if (!rst_n) begin
      rready_reg        <= 1'b0;
      lb_wr_valid_reg   <= 1'b0;
      rd_done_valid_reg <= 1'b0;
    end else begin
      rready_reg        <= init_done;
      lb_wr_valid_reg   <= r_take;
      rd_done_valid_reg <= r1_last && !r1_retry;
    end
  end

  always @(posedge clk) begin
    if (r_take) begin
      lb_wr_row_reg    <= {m_axi_rid[TRK_W-1:0], m_axi_rlast};
      lb_wr_data_reg   <= m_axi_rdata;
      lb_wr_poison_reg <= r_poison;
      lb_wr_resp_reg   <= m_axi_rresp;
    end
  end

  always @(posedge clk) begin
    if (lb_wr_valid_reg && !lb_wr_row_reg[0]) begin
      rd_resp0_reg[r1_trk] <= lb_wr_resp_reg;
    end
  end

  // Done is reported only once the second row is in the RAM
  always @(posedge clk) begin
    rd_done_trk_reg <= r1_trk;
  end

  assign m_axi_rready  = rready_reg;
  assign lb_wr_valid   = lb_wr_valid_reg;
  assign lb_wr_row     = lb_wr_row_reg;
  assign lb_wr_data    = lb_wr_data_reg;
  assign lb_wr_poison  = lb_wr_poison_reg;
  assign rd_done_valid = rd_done_valid_reg;
  assign rd_done_trk   = rd_done_trk_reg;

  // --------------------------------------------------------------------------
  // Read error report
  // --------------------------------------------------------------------------
  reg                        rd_rep_fail_reg;
  reg  [        ATT_W-1:0]   rd_rep_att_reg;
  reg  [              1:0]   rd_rep_resp_reg;
  reg  [`CVH_ERR_REP_W-1:1]  rd_report_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_rep_pend_reg <= 1'b0;
    end else begin
      rd_rep_pend_reg <= r1_last && r1_report;
    end
  end

  always @(posedge clk) begin
    rd_rep_trk_reg  <= r1_trk;
    rd_rep_fail_reg <= r1_err;
    rd_rep_att_reg  <= r1_att;
    rd_rep_resp_reg <= r1_worst;
  end

  reg rd_report_valid_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_report_valid_reg <= 1'b0;
    end else begin
      rd_report_valid_reg <= rd_rep_pend_reg;
    end
  end

  always @(posedge clk) begin
    rd_report_reg <= report(
        rd_rep_fail_reg ? `CVH_ERR_CLASS_MEM_RD_FAIL : `CVH_ERR_CLASS_MEM_RECOVERED,
        `CVH_ERR_UNIT_MEM_READ,
        {`CVH_HTID_TRK, rd_rep_trk_reg},
        rd_rep_att_reg,
        rd_rep_resp_reg,
        rd_grant_la
    );
  end

  assign rd_err_report = {rd_report_reg, rd_report_valid_reg};

  // --------------------------------------------------------------------------
  // Read bookkeeping
  // --------------------------------------------------------------------------
  wire [TRACKERS-1:0] rd_pick_mask = {TRACKERS{rd_pick}} & rd_grant;
  wire [TRACKERS-1:0] rd_drop_mask = {TRACKERS{chk_drop}} & (TRK_ONE << chk_trk_reg);
  wire [TRACKERS-1:0] rd_done_mask = {TRACKERS{rd_done_valid_reg}} & (TRK_ONE << rd_done_trk_reg);
  wire [TRACKERS-1:0] rd_again_mask = {TRACKERS{r1_last && r1_retry}} & (TRK_ONE << r1_trk);

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_busy_reg  <= {TRACKERS{1'b0}};
      rd_again_reg <= {TRACKERS{1'b0}};
      reads_reg    <= {READS_W{1'b0}};
    end else begin
      rd_busy_reg  <= (rd_busy_reg | rd_pick_mask) & ~rd_drop_mask & ~rd_done_mask;
      rd_again_reg <= (rd_again_reg & ~rd_pick_mask) | rd_again_mask;
      if (chk_issue && !chk_again_reg && !rd_done_valid_reg) begin
        reads_reg <= reads_reg + 1'b1;
      end else if (rd_done_valid_reg && !(chk_issue && !chk_again_reg)) begin
        reads_reg <= reads_reg - 1'b1;
      end
    end
  end

  // ==========================================================================
  // Writes
  // ==========================================================================

  // --------------------------------------------------------------------------
  // Pick
  // --------------------------------------------------------------------------
  reg  [      VICTIMS-1:0] wr_busy_reg;
  reg  [      VICTIMS-1:0] wr_again_reg;
  wire [      VICTIMS-1:0] wr_grant;
  wire [        VIC_W-1:0] wr_grant_idx;
  wire                     wr_grant_valid;
  reg  [         LA_W-1:0] wr_grant_la;
  reg                      awvalid_reg;
  reg  [`CVH_AXI_ID_W-1:0] awid_reg;
  reg  [    `CVH_PA_W-1:0] awaddr_reg;
  reg                      vd_rd_valid_reg;
  reg  [        VIC_W:0]   vd_rd_row_reg;
  reg                      vd_second_reg;
  reg  [      W_CNT_W-1:0] w_pending_reg;
  wire [      W_CNT_W-1:0] w_count;
  reg                      b1_valid_reg;
  reg  [        VIC_W-1:0] b1_vic_reg;
  reg  [              1:0] b1_resp_reg;
  wire                     b1_need_la;

  // A write response that touches the failed-line table or reports borrows the
  // line mux for one cycle
  wire                     wr_steal = b1_valid_reg && b1_need_la;
  wire [      VICTIMS-1:0] wr_mux_sel = wr_steal ? (VIC_ONE << b1_vic_reg) : wr_grant;

  wire                     aw_free = !awvalid_reg || m_axi_awready;
  wire                     w_room = ({1'b0, w_count} + {1'b0, w_pending_reg}) <= (W_DEPTH - 2);
  wire                     wr_pick = wr_grant_valid && aw_free && w_room && !vd_second_reg && !wr_steal;

  cvh_rr_arb #(
      .N(VICTIMS)
  ) u_wr_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (vic_wr_req & ~wr_busy_reg),
      .advance    (wr_pick),
      .grant_valid(wr_grant_valid),
      .grant      (wr_grant),
      .grant_idx  (wr_grant_idx)
  );

  always @* begin : b_wr_grant_la
    integer t;
    wr_grant_la = {LA_W{1'b0}};
    for (t = 0; t < VICTIMS; t = t + 1) begin
      wr_grant_la = wr_grant_la | ({LA_W{wr_mux_sel[t]}} & vic_la[t*LA_W+:LA_W]);
    end
  end

  // --------------------------------------------------------------------------
  // AW register
  // --------------------------------------------------------------------------
  reg                  wr_issue_valid_reg;
  reg [VIC_W-1:0]      wr_issue_vic_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      awvalid_reg <= 1'b0;
    end else if (aw_free) begin
      awvalid_reg <= wr_pick;
    end
  end

  always @(posedge clk) begin
    if (wr_pick) begin
      awid_reg   <= {`CVH_HTID_VIC, wr_grant_idx};
      awaddr_reg <= {wr_grant_la, {`CVH_LINE_OFS_W{1'b0}}};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_issue_valid_reg <= 1'b0;
    end else begin
      wr_issue_valid_reg <= awvalid_reg && m_axi_awready;
    end
  end

  always @(posedge clk) begin
    wr_issue_vic_reg <= awid_reg[VIC_W-1:0];
  end

  assign m_axi_awvalid  = awvalid_reg;
  assign m_axi_awid     = awid_reg;
  assign m_axi_awaddr   = awaddr_reg;
  assign m_axi_awlen    = `CVH_AXI_LINE_LEN;
  assign m_axi_awsize   = `CVH_AXI_LINE_SIZE;
  assign m_axi_awburst  = `CVH_AXI_BURST_INCR;
  assign wr_issue_valid = wr_issue_valid_reg;
  assign wr_issue_vic   = wr_issue_vic_reg;

  // --------------------------------------------------------------------------
  // Attempts per write
  // --------------------------------------------------------------------------
  reg [ATT_W-1:0] wr_att_reg[0:VICTIMS-1];

  always @(posedge clk) begin : b_wr_attempts
    integer v;
    for (v = 0; v < VICTIMS; v = v + 1) begin
      if (wr_pick && wr_grant[v]) begin
        wr_att_reg[v] <= wr_again_reg[v] ? wr_att_reg[v] + ATT_ONE : ATT_ONE;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Victim data read, two rows per write
  // --------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n) begin
      vd_rd_valid_reg <= 1'b0;
      vd_second_reg   <= 1'b0;
    end else begin
      vd_rd_valid_reg <= wr_pick || vd_second_reg;
      vd_second_reg   <= wr_pick;
    end
  end

  always @(posedge clk) begin
    if (wr_pick) begin
      vd_rd_row_reg <= {wr_grant_idx, 1'b0};
    end else if (vd_second_reg) begin
      vd_rd_row_reg <= {vd_rd_row_reg[VIC_W:1], 1'b1};
    end
  end

  assign vd_rd_valid = vd_rd_valid_reg;
  assign vd_rd_row   = vd_rd_row_reg;

  // Line of the rows coming back, for error reports. Picks are two cycles
  // apart and rows return three cycles after the pick, so two slots suffice.
  reg            w_arrive_last_reg;
  reg            vd_pick_slot_reg;
  reg            vd_out_slot_reg;
  reg [LA_W-1:0] vd_la_reg[0:1];

  always @(posedge clk) begin
    if (!rst_n) begin
      vd_pick_slot_reg <= 1'b0;
      vd_out_slot_reg  <= 1'b0;
    end else begin
      if (wr_pick) begin
        vd_pick_slot_reg <= !vd_pick_slot_reg;
      end
      if (vd_rd_data_valid && w_arrive_last_reg) begin
        vd_out_slot_reg <= !vd_out_slot_reg;
      end
    end
  end

  always @(posedge clk) begin
    if (wr_pick) begin
      vd_la_reg[vd_pick_slot_reg] <= wr_grant_la;
    end
  end

  assign vd_rd_la = vd_la_reg[vd_out_slot_reg];

  // --------------------------------------------------------------------------
  // W beat queue
  // --------------------------------------------------------------------------
  wire                 unused_w_full;
  wire                 w_empty;
  wire                 w_pop;
  wire [W_ENTRY_W-1:0] w_head;

  // Rows come back in pick order, beat 0 then beat 1
  always @(posedge clk) begin
    if (!rst_n) begin
      w_arrive_last_reg <= 1'b0;
    end else if (vd_rd_data_valid) begin
      w_arrive_last_reg <= !w_arrive_last_reg;
    end
  end

  cvh_fifo #(
      .WIDTH(W_ENTRY_W),
      .DEPTH(W_DEPTH)
  ) u_w_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (vd_rd_data_valid),
      .push_data({w_arrive_last_reg, vd_rd_poison, vd_rd_data}),
      .full     (unused_w_full),
      .pop      (w_pop),
      .pop_data (w_head),
      .empty    (w_empty),
      .count    (w_count)
  );

  wire [W_CNT_W-1:0] w_pick_beats = {{(W_CNT_W - 2) {1'b0}}, wr_pick, 1'b0};

  always @(posedge clk) begin
    if (!rst_n) begin
      w_pending_reg <= {W_CNT_W{1'b0}};
    end else begin
      w_pending_reg <= w_pending_reg + w_pick_beats - {{(W_CNT_W - 1) {1'b0}}, vd_rd_data_valid};
    end
  end

  // --------------------------------------------------------------------------
  // W register
  // --------------------------------------------------------------------------
  reg                    wvalid_reg;
  reg  [`CVH_DATA_W-1:0] wdata_reg;
  reg                    wlast_reg;
  reg                    wuser_reg;
  reg  [            2:0] aw_open_reg;

  // A burst starts only after its AW has been accepted
  wire                   head_last = w_head[W_ENTRY_W-1];
  wire                   w_load_ok = head_last || (aw_open_reg != 3'd0);
  wire                   w_reg_free = !wvalid_reg || m_axi_wready;
  wire                   aw_take = awvalid_reg && m_axi_awready;

  assign w_pop = !w_empty && w_reg_free && w_load_ok;

  always @(posedge clk) begin
    if (!rst_n) begin
      wvalid_reg  <= 1'b0;
      aw_open_reg <= 3'd0;
    end else begin
      if (w_reg_free) begin
        wvalid_reg <= w_pop;
      end
      aw_open_reg <= aw_open_reg + {2'd0, aw_take} - {2'd0, w_pop && !head_last};
    end
  end

  always @(posedge clk) begin
    if (w_pop) begin
      wlast_reg <= head_last;
      wuser_reg <= w_head[`CVH_DATA_W];
      wdata_reg <= w_head[`CVH_DATA_W-1:0];
    end
  end

  assign m_axi_wvalid = wvalid_reg;
  assign m_axi_wdata  = wdata_reg;
  assign m_axi_wstrb  = {`CVH_STRB_W{1'b1}};
  assign m_axi_wlast  = wlast_reg;
  assign m_axi_wuser  = wuser_reg;

  // --------------------------------------------------------------------------
  // B responses
  // --------------------------------------------------------------------------
  // B1 decides between retry and completion and fetches the line when the
  // failed-line table or an error report needs it. B2 updates the table and
  // completes the entry, so a read held by the entry sees the table updated.
  reg                   bready_reg;
  reg                   b2_valid_reg;
  reg  [     VIC_W-1:0] b2_vic_reg;
  reg  [           1:0] b2_resp_reg;
  reg  [     ATT_W-1:0] b2_att_reg;
  reg                   b2_retry_reg;
  reg                   b2_need_la_reg;
  reg  [      LA_W-1:0] b2_la_reg;

  wire                  b_to_vic = (m_axi_bid[VIC_W] == `CVH_HTID_VIC);
  wire                  b_take = m_axi_bvalid && bready_reg && b_to_vic;
  wire [     ATT_W-1:0] b1_att = wr_att_reg[b1_vic_reg];
  wire                  b1_err = b1_resp_reg[1];
  wire                  b1_retry = b1_err && (b1_att <= {1'b0, ctrl_mem_retry});

  assign b1_need_la = b1_err ? !b1_retry : ((b1_att != ATT_ONE) || (flt_used != 4'd0));

  always @(posedge clk) begin
    if (!rst_n) begin
      bready_reg   <= 1'b0;
      b1_valid_reg <= 1'b0;
      b2_valid_reg <= 1'b0;
    end else begin
      bready_reg   <= init_done;
      b1_valid_reg <= b_take;
      b2_valid_reg <= b1_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (b_take) begin
      b1_vic_reg  <= m_axi_bid[VIC_W-1:0];
      b1_resp_reg <= m_axi_bresp;
    end
  end

  always @(posedge clk) begin
    b2_vic_reg     <= b1_vic_reg;
    b2_resp_reg    <= b1_resp_reg;
    b2_att_reg     <= b1_att;
    b2_retry_reg   <= b1_retry;
    b2_need_la_reg <= b1_need_la;
    b2_la_reg      <= wr_grant_la;
  end

  wire b2_err = b2_resp_reg[1];
  wire b2_final = b2_valid_reg && !b2_retry_reg;

  assign flt_update_valid = b2_final && b2_need_la_reg;
  assign flt_update_fail  = b2_err;
  assign flt_update_la    = b2_la_reg;

  // --------------------------------------------------------------------------
  // Write error report
  // --------------------------------------------------------------------------
  reg [`CVH_ERR_REP_W-1:1] wr_report_reg;

  wire [`CVH_ERR_CLASS_W-1:0] wr_class = !b2_err ? `CVH_ERR_CLASS_MEM_RECOVERED :
                                         (flt_present || !flt_full) ? `CVH_ERR_CLASS_MEM_WR_FAIL :
                                         `CVH_ERR_CLASS_FLT_FULL;

  reg wr_report_valid_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_report_valid_reg <= 1'b0;
    end else begin
      wr_report_valid_reg <= b2_final && (b2_err || (b2_att_reg != ATT_ONE));
    end
  end

  always @(posedge clk) begin
    wr_report_reg <= report(
        wr_class,
        `CVH_ERR_UNIT_MEM_WRITE,
        {`CVH_HTID_VIC, b2_vic_reg},
        b2_att_reg,
        b2_resp_reg,
        b2_la_reg
    );
  end

  assign wr_err_report = {wr_report_reg, wr_report_valid_reg};

  // --------------------------------------------------------------------------
  // Write bookkeeping
  // --------------------------------------------------------------------------
  wire [VICTIMS-1:0] wr_pick_mask = {VICTIMS{wr_pick}} & wr_grant;
  wire [VICTIMS-1:0] wr_done_mask = {VICTIMS{b2_valid_reg}} & (VIC_ONE << b2_vic_reg);
  wire [VICTIMS-1:0] wr_again_mask = {VICTIMS{b2_retry_reg}} & wr_done_mask;

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_busy_reg  <= {VICTIMS{1'b0}};
      wr_again_reg <= {VICTIMS{1'b0}};
    end else begin
      wr_busy_reg  <= (wr_busy_reg | wr_pick_mask) & ~wr_done_mask;
      wr_again_reg <= (wr_again_reg & ~wr_pick_mask) | wr_again_mask;
    end
  end

  assign m_axi_bready  = bready_reg;
  assign wr_done_valid = b2_valid_reg;
  assign wr_done_vic   = b2_vic_reg;
  assign wr_done_resp  = b2_resp_reg;
  assign wr_done_retry = b2_valid_reg && b2_retry_reg;

endmodule
