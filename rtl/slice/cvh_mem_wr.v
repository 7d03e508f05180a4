// ============================================================================
// cvh_mem_wr.v
// Memory writes from the victim entries
// ============================================================================
`include "cvh_defs.vh"
`include "cvh_regs.vh"

module cvh_mem_wr #(
    parameter VICTIMS = 64
) (
    input  wire                              clk,
    input  wire                              rst_n,
    input  wire                              init_done,
    input  wire [`CVH_MEM_RETRY_COUNT_W-1:0] ctrl_mem_retry,

    // Write requests from the victim entries
    input  wire [               VICTIMS-1:0] vic_wr_req,
    input  wire [     VICTIMS*`CVH_LA_W-1:0] vic_la,
    output wire                              wr_issue_valid,
    output wire [       $clog2(VICTIMS)-1:0] wr_issue_vic,
    output wire                              wr_done_valid,
    output wire [       $clog2(VICTIMS)-1:0] wr_done_vic,
    output wire [                       1:0] wr_done_resp,
    output wire                              wr_done_retry,

    // Victim data read
    output wire                              vd_rd_valid,
    output wire [         $clog2(VICTIMS):0] vd_rd_row,
    input  wire                              vd_rd_data_valid,
    input  wire [           `CVH_DATA_W-1:0] vd_rd_data,
    input  wire                              vd_rd_poison,
    output wire [             `CVH_LA_W-1:0] vd_rd_la,

    // Failed-line table update
    input  wire [                       3:0] flt_used,
    output wire                              flt_update_valid,
    output wire                              flt_update_fail,
    output wire [             `CVH_LA_W-1:0] flt_update_la,
    input  wire                              flt_present,
    input  wire                              flt_full,

    // Error report
    output wire [        `CVH_ERR_REP_W-1:0] wr_err_report,

    // AXI4 write address
    output wire                              m_axi_awvalid,
    input  wire                              m_axi_awready,
    output wire [         `CVH_AXI_ID_W-1:0] m_axi_awid,
    output wire [             `CVH_PA_W-1:0] m_axi_awaddr,
    output wire [                       7:0] m_axi_awlen,
    output wire [                       2:0] m_axi_awsize,
    output wire [                       1:0] m_axi_awburst,

    // AXI4 write data
    output wire                              m_axi_wvalid,
    input  wire                              m_axi_wready,
    output wire [           `CVH_DATA_W-1:0] m_axi_wdata,
    output wire [           `CVH_STRB_W-1:0] m_axi_wstrb,
    output wire                              m_axi_wlast,
    output wire                              m_axi_wuser,

    // AXI4 write response
    input  wire                              m_axi_bvalid,
    output wire                              m_axi_bready,
    input  wire [         `CVH_AXI_ID_W-1:0] m_axi_bid,
    input  wire [                       1:0] m_axi_bresp
);

  localparam W_DEPTH = 4;
  localparam W_CNT_W = $clog2(W_DEPTH + 1);
  localparam W_ENTRY_W = `CVH_DATA_W + 2;
  localparam VIC_W = $clog2(VICTIMS);
  localparam LA_W = `CVH_LA_W;
  localparam RETRY_W = `CVH_MEM_RETRY_COUNT_W;
  // Attempts reach MEM_RETRY + 1, one more than the retry count can hold
  localparam ATT_W = RETRY_W + 1;
  localparam [ATT_W-1:0] ATT_ONE = {{(ATT_W - 1) {1'b0}}, 1'b1};
  localparam [VICTIMS-1:0] VIC_ONE = {{(VICTIMS - 1) {1'b0}}, 1'b1};

  `include "cvh_mem_report.vh"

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
      awid_reg   <= {`CVH_AXI_ID_WR, {(`CVH_AXI_ID_W - 1 - VIC_W) {1'b0}}, wr_grant_idx};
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

  wire [`CVH_AXI_ID_W-1:0] b_vic_id = {1'b0, m_axi_bid[`CVH_AXI_ID_W-2:0]};
  wire                     b_to_vic = (m_axi_bid[`CVH_AXI_ID_W-1] == `CVH_AXI_ID_WR)
                                   && (b_vic_id < VICTIMS[`CVH_AXI_ID_W-1:0]);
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
    wr_report_reg <= cvh_mem_report(
        `CVH_ERR_UNIT_MEM_WRITE,
        wr_class,
        {`CVH_HTID_VIC, {(`CVH_VIC_W - VIC_W) {1'b0}}, b2_vic_reg},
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
