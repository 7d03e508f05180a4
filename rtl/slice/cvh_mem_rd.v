// ============================================================================
// cvh_mem_rd.v
// Memory reads and the line buffer table
// ============================================================================
`include "cvh_defs.vh"
`include "cvh_regs.vh"

module cvh_mem_rd #(
    parameter MEM_READS = 48,
    parameter TRACKERS  = 64,
    parameter LINE_BUFS = 64,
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

    // Buffer of each tracker
    input  wire                                  rel_valid,
    input  wire [          $clog2(TRACKERS)-1:0] rel_trk,
    output wire [TRACKERS*$clog2(LINE_BUFS)-1:0] trk_buf,

    // Hand-off from a releasing tracker
    input  wire                                det_valid,
    input  wire [        $clog2(TRACKERS)-1:0] det_trk,
    input  wire [             `CVH_CORE_W-1:0] det_src,
    input  wire [              `CVH_TXN_W-1:0] det_txn,
    input  wire [           `CVH_GSTATE_W-1:0] det_gstate,
    input  wire                                det_need_ack,
    input  wire                                det_hold,
    input  wire [         $clog2(SF_SETS)-1:0] det_set,
    input  wire [                         3:0] det_way,

    // CompData and CompAck of detached buffers
    output wire [                       LINE_BUFS-1:0] lb_data_req,
    output wire [           LINE_BUFS*`CVH_CORE_W-1:0] lb_src,
    output wire [            LINE_BUFS*`CVH_TXN_W-1:0] lb_txn,
    output wire [         LINE_BUFS*`CVH_GSTATE_W-1:0] lb_gstate,
    input  wire                                        data_sent_valid,
    input  wire [               $clog2(LINE_BUFS)-1:0] data_sent_buf,
    output wire [                       LINE_BUFS-1:0] lb_acking,
    input  wire [                  `CVH_RSP_SLOTS-1:0] ack_valid,
    input  wire [`CVH_RSP_SLOTS*$clog2(LINE_BUFS)-1:0] ack_buf,

    // Line and way holds of detached buffers
    output wire [               LINE_BUFS-1:0] lb_held,
    output wire [     LINE_BUFS*`CVH_LA_W-1:0] lb_la,
    output wire [             LINE_BUFS*6-1:0] lb_wait_flags,
    input  wire [               `CVH_LA_W-1:0] alloc_la,
    output reg                                 line_hit,
    output reg  [       $clog2(LINE_BUFS)-1:0] line_idx,
    input  wire [         $clog2(SF_SETS)-1:0] bw_set,
    output reg  [                        11:0] bw_ways,
    input  wire [         $clog2(SF_SETS)-1:0] res_set,
    output reg                                 res_set_held,
    output wire                                free_hold,
    output wire [         $clog2(SF_SETS)-1:0] free_set,

    // Victim hold query and failed-line table
    output wire [               `CVH_LA_W-1:0] hold_la,
    input  wire                                hold_hit,
    input  wire                                flt_look_hit,
    input  wire                                poison_all,

    // Line buffer write
    output wire                                lb_wr_valid,
    output wire [         $clog2(LINE_BUFS):0] lb_wr_row,
    output wire [             `CVH_DATA_W-1:0] lb_wr_data,
    output wire                                lb_wr_poison,

    // Error report
    output wire [          `CVH_ERR_REP_W-1:0] rd_err_report,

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

  localparam READS_W = $clog2(MEM_READS + 1);
  localparam TRK_W = $clog2(TRACKERS);
  localparam LB_W = $clog2(LINE_BUFS);
  localparam LA_W = `CVH_LA_W;
  localparam SET_W = $clog2(SF_SETS);
  localparam CORE_W = `CVH_CORE_W;
  localparam TXN_W = `CVH_TXN_W;
  localparam GS_W = `CVH_GSTATE_W;
  localparam SLOTS = `CVH_RSP_SLOTS;
  localparam WAYS = 12;
  localparam RETRY_W = `CVH_MEM_RETRY_COUNT_W;
  // Attempts reach MEM_RETRY + 1, one more than the retry count can hold
  localparam ATT_W = RETRY_W + 1;
  localparam [ATT_W-1:0] ATT_ONE = {{(ATT_W - 1) {1'b0}}, 1'b1};
  localparam [TRACKERS-1:0] TRK_ONE = {{(TRACKERS - 1) {1'b0}}, 1'b1};
  localparam [LINE_BUFS-1:0] LB_ONE = {{(LINE_BUFS - 1) {1'b0}}, 1'b1};
  localparam [3:0] PROTO_STRAY_R = 4'd8;

  `include "cvh_mem_report.vh"

  // ==========================================================================
  // Line buffer table
  // ==========================================================================
  reg  [LINE_BUFS-1:0] lb_valid_reg;
  reg  [LINE_BUFS-1:0] lb_again_reg;
  reg  [LINE_BUFS-1:0] lb_rd_open_reg;
  reg  [LINE_BUFS-1:0] lb_flt_reg;
  reg  [     LA_W-1:0] lb_la_reg   [0:LINE_BUFS-1];
  reg  [    TRK_W-1:0] lb_trk_reg  [0:LINE_BUFS-1];
  reg  [    ATT_W-1:0] lb_att_reg  [0:LINE_BUFS-1];
  reg  [          1:0] lb_resp0_reg[0:LINE_BUFS-1];
  reg  [ TRACKERS-1:0] trk_has_buf_reg;
  reg  [     LB_W-1:0] trk_buf_reg [0:TRACKERS-1];

  // Lowest free buffer
  reg  [     LB_W-1:0] lb_free_idx;
  reg                  lb_free_any;

  always @* begin : p_lb_free
    integer b;
    lb_free_idx = {LB_W{1'b0}};
    lb_free_any = 1'b0;
    for (b = LINE_BUFS - 1; b >= 0; b = b - 1) begin
      if (!lb_valid_reg[b]) begin
        lb_free_idx = b[LB_W-1:0];
        lb_free_any = 1'b1;
      end
    end
  end

  // A second free buffer besides the lowest
  wire [LINE_BUFS-1:0] lb_free = ~lb_valid_reg;
  wire                 lb_free_two = |(lb_free & (lb_free - LB_ONE));

  genvar g;
  generate
    for (g = 0; g < TRACKERS; g = g + 1) begin : g_trk_buf
      assign trk_buf[g*LB_W+:LB_W] = trk_buf_reg[g];
    end
  endgenerate

  // ==========================================================================
  // Pick
  // ==========================================================================

  // A retry goes ahead of new reads and keeps its buffer and its pool place
  reg  [ TRACKERS-1:0] rd_busy_reg;
  wire [ TRACKERS-1:0] new_grant;
  wire [    TRK_W-1:0] new_grant_idx;
  wire                 new_grant_valid;
  wire [LINE_BUFS-1:0] again_grant;
  wire [     LB_W-1:0] again_grant_idx;
  wire                 again_grant_valid;
  wire                 chk_free;
  wire                 pool_next;
  wire                 pick_again = again_grant_valid && chk_free;
  wire                 pick_new = new_grant_valid && chk_free && !again_grant_valid && pool_next;
  reg  [     LA_W-1:0] new_grant_la;

  cvh_rr_arb #(
      .N(TRACKERS)
  ) u_new_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (trk_rd_req & ~rd_busy_reg),
      .advance    (pick_new),
      .grant_valid(new_grant_valid),
      .grant      (new_grant),
      .grant_idx  (new_grant_idx)
  );

  cvh_rr_arb #(
      .N(LINE_BUFS)
  ) u_again_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (lb_again_reg),
      .advance    (pick_again),
      .grant_valid(again_grant_valid),
      .grant      (again_grant),
      .grant_idx  (again_grant_idx)
  );

  always @* begin : p_new_grant_la
    integer t;
    new_grant_la = {LA_W{1'b0}};
    for (t = 0; t < TRACKERS; t = t + 1) begin
      new_grant_la = new_grant_la | ({LA_W{new_grant[t]}} & trk_la[t*LA_W+:LA_W]);
    end
  end

  // ==========================================================================
  // Hold and pool check
  // ==========================================================================
  reg                      chk_valid_reg;
  reg                      chk_again_reg;
  reg  [        TRK_W-1:0] chk_trk_reg;
  reg  [         LB_W-1:0] chk_buf_reg;
  reg  [         LA_W-1:0] chk_la_reg;
  reg  [      READS_W-1:0] reads_reg;
  reg                      arvalid_reg;
  reg                      ar_again_reg;
  reg  [`CVH_AXI_ID_W-1:0] arid_reg;
  reg  [    `CVH_PA_W-1:0] araddr_reg;

  // A retry has passed the hold check before. A new read enters the check
  // stage only with room in the pool (pool_next), and a hold hit drops it
  // with its tracker's request left up.
  wire                     ar_free = !arvalid_reg || m_axi_arready;
  wire                     chk_drop = chk_valid_reg && !chk_again_reg && hold_hit;
  wire                     chk_issue = chk_valid_reg && ar_free && (chk_again_reg || !hold_hit);
  wire                     chk_new = chk_issue && !chk_again_reg;
  wire [         LB_W-1:0] chk_buf = chk_again_reg ? chk_buf_reg : lb_free_idx;

  assign chk_free = !chk_valid_reg || chk_drop || chk_issue;
  assign hold_la  = chk_la_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      chk_valid_reg <= 1'b0;
    end else if (chk_free) begin
      chk_valid_reg <= pick_again || pick_new;
    end
  end

  always @(posedge clk) begin
    if (pick_again) begin
      chk_again_reg <= 1'b1;
      chk_buf_reg   <= again_grant_idx;
      chk_la_reg    <= lb_la_reg[again_grant_idx];
    end else if (pick_new) begin
      chk_again_reg <= 1'b0;
      chk_trk_reg   <= new_grant_idx;
      chk_la_reg    <= new_grant_la;
    end
  end

  // ==========================================================================
  // AR register
  // ==========================================================================
  reg             rd_issue_valid_reg;
  reg [LB_W-1:0]  rd_issue_buf_reg;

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
      arid_reg     <= {`CVH_AXI_ID_RD, {(`CVH_AXI_ID_W - 1 - LB_W) {1'b0}}, chk_buf};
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
    rd_issue_buf_reg <= arid_reg[LB_W-1:0];
  end

  assign m_axi_arvalid  = arvalid_reg;
  assign m_axi_arid     = arid_reg;
  assign m_axi_araddr   = araddr_reg;
  assign m_axi_arlen    = `CVH_AXI_LINE_LEN;
  assign m_axi_arsize   = `CVH_AXI_LINE_SIZE;
  assign m_axi_arburst  = `CVH_AXI_BURST_INCR;
  assign rd_issue_valid = rd_issue_valid_reg;
  assign rd_issue_trk   = lb_trk_reg[rd_issue_buf_reg];

  // ==========================================================================
  // Buffer fields at issue
  // ==========================================================================
  always @(posedge clk) begin : b_lb_issue
    integer b;
    for (b = 0; b < LINE_BUFS; b = b + 1) begin
      if (chk_issue && (chk_buf == b[LB_W-1:0])) begin
        lb_att_reg[b] <= chk_again_reg ? lb_att_reg[b] + ATT_ONE : ATT_ONE;
        lb_flt_reg[b] <= flt_look_hit;
        if (!chk_again_reg) begin
          lb_la_reg[b]  <= chk_la_reg;
          lb_trk_reg[b] <= chk_trk_reg;
        end
      end
    end
  end

  always @(posedge clk) begin : b_trk_issue
    integer t;
    for (t = 0; t < TRACKERS; t = t + 1) begin
      if (chk_new && (chk_trk_reg == t[TRK_W-1:0])) begin
        trk_buf_reg[t] <= lb_free_idx;
      end
    end
  end

  // ==========================================================================
  // R beats into the line buffer
  // ==========================================================================
  reg                    rready_reg;
  reg                    lb_wr_valid_reg;
  reg  [       LB_W:0]   lb_wr_row_reg;
  reg  [`CVH_DATA_W-1:0] lb_wr_data_reg;
  reg                    lb_wr_poison_reg;
  reg  [            1:0] lb_wr_resp_reg;
  reg                    r1_stray_reg;
  reg                    r1_named_reg;
  reg                    rd_done_valid_reg;
  reg  [     LB_W-1:0]   rd_done_buf_reg;

  wire [`CVH_AXI_ID_W-1:0] r_buf_id = {1'b0, m_axi_rid[`CVH_AXI_ID_W-2:0]};
  wire                     r_to_buf = (m_axi_rid[`CVH_AXI_ID_W-1] == `CVH_AXI_ID_RD)
                                    && (r_buf_id < LINE_BUFS[`CVH_AXI_ID_W-1:0]);
  wire                   r_beat = m_axi_rvalid && rready_reg;

  // A beat whose RID names no read in flight is taken off the bus and
  // dropped. The open-bit lookup feeds only the write-valid and stray flops,
  // like the poison lookup below, so the beat registers keep their short enable.
  wire                   r_open = r_to_buf && lb_rd_open_reg[m_axi_rid[LB_W-1:0]];
  wire                   r_take = r_beat && r_open;
  wire                   r_stray = r_beat && !r_open;

  // An error beat, a line in the failed-line table and the slice poison flag
  // all poison the beat. A beat of an attempt that is retried is overwritten.
  wire                   r_poison = m_axi_rresp[1] || lb_flt_reg[m_axi_rid[LB_W-1:0]] || poison_all;

  // Outcome of an attempt at its last beat
  wire [     LB_W-1:0]   r1_buf = lb_wr_row_reg[LB_W:1];
  wire                   r1_last = lb_wr_valid_reg && lb_wr_row_reg[0];
  wire [            1:0] r1_resp0 = lb_resp0_reg[r1_buf];
  wire [      ATT_W-1:0] r1_att = lb_att_reg[r1_buf];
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
      r1_stray_reg      <= 1'b0;
      rd_done_valid_reg <= 1'b0;
    end else begin
      rready_reg        <= init_done;
      lb_wr_valid_reg   <= r_take;
      r1_stray_reg      <= r_stray;
      rd_done_valid_reg <= r1_last && !r1_retry;
    end
  end

  always @(posedge clk) begin
    if (r_beat) begin
      lb_wr_row_reg    <= {m_axi_rid[LB_W-1:0], m_axi_rlast};
      lb_wr_data_reg   <= m_axi_rdata;
      lb_wr_poison_reg <= r_poison;
      lb_wr_resp_reg   <= m_axi_rresp;
      r1_named_reg     <= r_to_buf;
    end
  end

  always @(posedge clk) begin
    if (lb_wr_valid_reg && !lb_wr_row_reg[0]) begin
      lb_resp0_reg[r1_buf] <= lb_wr_resp_reg;
    end
  end

  // Done is reported only once the second row is in the RAM
  always @(posedge clk) begin
    rd_done_buf_reg <= r1_buf;
  end

  assign m_axi_rready  = rready_reg;
  assign lb_wr_valid   = lb_wr_valid_reg;
  assign lb_wr_row     = lb_wr_row_reg;
  assign lb_wr_data    = lb_wr_data_reg;
  assign lb_wr_poison  = lb_wr_poison_reg;
  assign rd_done_trk   = lb_trk_reg[rd_done_buf_reg];

  // ==========================================================================
  // Hand-off
  // ==========================================================================

  // A detached buffer finishes the transaction of its former tracker. It
  // sends CompData once both beats are in, holds the line and the way until
  // then and, if asked, until the CompAck quoting the buffer, and frees one
  // buffer a cycle.
  reg  [LINE_BUFS-1:0] lb_det_reg;
  reg  [LINE_BUFS-1:0] lb_done_reg;
  reg  [LINE_BUFS-1:0] lb_sent_reg;
  reg  [LINE_BUFS-1:0] lb_acked_reg;
  reg  [LINE_BUFS-1:0] lb_need_ack_reg;
  reg  [LINE_BUFS-1:0] lb_hold_reg;
  reg  [   CORE_W-1:0] lb_src_reg   [0:LINE_BUFS-1];
  reg  [    TXN_W-1:0] lb_txn_reg   [0:LINE_BUFS-1];
  reg  [     GS_W-1:0] lb_gstate_reg[0:LINE_BUFS-1];
  reg  [    SET_W-1:0] lb_set_reg   [0:LINE_BUFS-1];
  reg  [          3:0] lb_way_reg   [0:LINE_BUFS-1];

  wire [     LB_W-1:0] det_buf = trk_buf_reg[det_trk];
  wire [LINE_BUFS-1:0] lb_finished = lb_det_reg & lb_sent_reg & (lb_acked_reg | ~lb_need_ack_reg);
  reg  [     LB_W-1:0] fin_idx;
  reg                  fin_any;

  always @* begin : p_fin
    integer b;
    fin_idx = {LB_W{1'b0}};
    fin_any = 1'b0;
    for (b = LINE_BUFS - 1; b >= 0; b = b - 1) begin
      if (lb_finished[b]) begin
        fin_idx = b[LB_W-1:0];
        fin_any = 1'b1;
      end
    end
  end

  always @(posedge clk) begin : b_lb_det
    integer b;
    for (b = 0; b < LINE_BUFS; b = b + 1) begin
      if (det_valid && (det_buf == b[LB_W-1:0])) begin
        lb_need_ack_reg[b] <= det_need_ack;
        lb_hold_reg[b]     <= det_hold;
        lb_src_reg[b]      <= det_src;
        lb_txn_reg[b]      <= det_txn;
        lb_gstate_reg[b]   <= det_gstate;
        lb_set_reg[b]      <= det_set;
        lb_way_reg[b]      <= det_way;
      end
    end
  end

  reg [LINE_BUFS-1:0] ack_mask;

  always @* begin : p_ack_mask
    integer j;
    ack_mask = {LINE_BUFS{1'b0}};
    for (j = 0; j < SLOTS; j = j + 1) begin
      if (ack_valid[j]) begin
        ack_mask = ack_mask | (LB_ONE << ack_buf[j*LB_W+:LB_W]);
      end
    end
  end

  wire [LINE_BUFS-1:0] lb_det_mask = {LINE_BUFS{det_valid}} & (LB_ONE << det_buf);
  wire [LINE_BUFS-1:0] lb_done_mask = {LINE_BUFS{rd_done_valid_reg}} & (LB_ONE << rd_done_buf_reg);
  wire [LINE_BUFS-1:0] lb_sent_mask = {LINE_BUFS{data_sent_valid}} & (LB_ONE << data_sent_buf);
  wire [LINE_BUFS-1:0] lb_fin_mask = {LINE_BUFS{fin_any}} & (LB_ONE << fin_idx);
  wire [LINE_BUFS-1:0] lb_new_mask;

  always @(posedge clk) begin
    if (!rst_n) begin
      lb_det_reg   <= {LINE_BUFS{1'b0}};
      lb_done_reg  <= {LINE_BUFS{1'b0}};
      lb_sent_reg  <= {LINE_BUFS{1'b0}};
      lb_acked_reg <= {LINE_BUFS{1'b0}};
    end else begin
      lb_det_reg   <= (lb_det_reg | lb_det_mask) & ~lb_fin_mask;
      lb_done_reg  <= (lb_done_reg | lb_done_mask) & ~lb_new_mask;
      lb_sent_reg  <= (lb_sent_reg | lb_sent_mask) & ~lb_new_mask;
      lb_acked_reg <= (lb_acked_reg | (ack_mask & lb_det_reg)) & ~lb_new_mask;
    end
  end

  // Freed way, a cycle after the buffer leaves the set-held compare
  reg             free_hold_reg;
  reg [SET_W-1:0] free_set_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      free_hold_reg <= 1'b0;
    end else begin
      free_hold_reg <= fin_any && lb_hold_reg[fin_idx];
    end
  end

  always @(posedge clk) begin
    free_set_reg <= lb_set_reg[fin_idx];
  end

  assign free_hold = free_hold_reg;
  assign free_set  = free_set_reg;

  // Per-buffer outputs
  generate
    for (g = 0; g < LINE_BUFS; g = g + 1) begin : g_lb_out
      assign lb_src[g*CORE_W+:CORE_W]  = lb_src_reg[g];
      assign lb_txn[g*TXN_W+:TXN_W]    = lb_txn_reg[g];
      assign lb_gstate[g*GS_W+:GS_W]   = lb_gstate_reg[g];
      assign lb_la[g*LA_W+:LA_W]       = lb_la_reg[g];
      // Lookup, snoop responses, memory read, data to send, write data, CompAck
      assign lb_wait_flags[g*6+:6] = {
        lb_sent_reg[g] && lb_need_ack_reg[g] && !lb_acked_reg[g],
        1'b0,
        lb_done_reg[g] && !lb_sent_reg[g],
        !lb_done_reg[g],
        2'b00
      };
    end
  endgenerate

  // A detached buffer's tracker may already serve another request. A read
  // that completes in the hand-off cycle still reaches the tracker, which
  // releases in the next cycle, so the release arbiter stays off this path.
  assign rd_done_valid = rd_done_valid_reg && !lb_det_reg[rd_done_buf_reg];

  // A CompAck is taken only after the buffer's CompData has gone out, so an
  // early one is refused and the buffer keeps the line
  assign lb_data_req = lb_det_reg & lb_done_reg & ~lb_sent_reg;
  assign lb_acking   = lb_det_reg & lb_need_ack_reg & lb_sent_reg & ~lb_acked_reg;
  assign lb_held     = lb_det_reg;

  // Line, busy-way and set-held compares
  always @* begin : p_lb_compare
    integer b;
    line_hit     = 1'b0;
    line_idx     = {LB_W{1'b0}};
    bw_ways      = {WAYS{1'b0}};
    res_set_held = 1'b0;
    for (b = 0; b < LINE_BUFS; b = b + 1) begin
      if (lb_det_reg[b] && (lb_la_reg[b] == alloc_la)) begin
        line_hit = 1'b1;
        line_idx = b[LB_W-1:0];
      end
      if (lb_det_reg[b] && lb_hold_reg[b] && (lb_set_reg[b] == bw_set)) begin
        bw_ways = bw_ways | ({{(WAYS - 1) {1'b0}}, 1'b1} << lb_way_reg[b]);
      end
      if (lb_det_reg[b] && lb_hold_reg[b] && (lb_set_reg[b] == res_set)) begin
        res_set_held = 1'b1;
      end
    end
  end

  // ==========================================================================
  // Read error report
  // ==========================================================================
  reg                        rd_rep_valid_reg;
  reg  [         LB_W-1:0]   rd_rep_buf_reg;
  reg                        rd_rep_stray_reg;
  reg                        rd_rep_named_reg;
  reg                        rd_rep_fail_reg;
  reg  [        ATT_W-1:0]   rd_rep_att_reg;
  reg  [              1:0]   rd_rep_resp_reg;
  reg                        rd_report_valid_reg;
  reg  [`CVH_ERR_REP_W-1:1]  rd_report_reg;

  // A stray beat reaches this stage with the delay of a last beat, and the
  // bus carries one beat a cycle, so a stray report and a read report never
  // fall in one cycle.
  always @(posedge clk) begin
    if (!rst_n) begin
      rd_rep_valid_reg    <= 1'b0;
      rd_report_valid_reg <= 1'b0;
    end else begin
      rd_rep_valid_reg    <= (r1_last && r1_report) || r1_stray_reg;
      rd_report_valid_reg <= rd_rep_valid_reg;
    end
  end

  always @(posedge clk) begin
    rd_rep_buf_reg   <= r1_buf;
    rd_rep_stray_reg <= r1_stray_reg;
    rd_rep_named_reg <= r1_named_reg;
    rd_rep_fail_reg  <= r1_err;
    rd_rep_att_reg   <= r1_att;
    rd_rep_resp_reg  <= r1_worst;
  end

  wire [`CVH_HTID_W-1:0] rd_rep_htid = {`CVH_HTID_LB, {(`CVH_LB_W - LB_W) {1'b0}}, rd_rep_buf_reg};

  always @(posedge clk) begin
    if (rd_rep_stray_reg) begin
      rd_report_reg <= cvh_mem_proto_report(
          `CVH_ERR_UNIT_MEM_READ,
          PROTO_STRAY_R,
          rd_rep_named_reg,
          rd_rep_htid
      );
    end else begin
      rd_report_reg <= cvh_mem_report(
          `CVH_ERR_UNIT_MEM_READ,
          rd_rep_fail_reg ? `CVH_ERR_CLASS_MEM_RD_FAIL : `CVH_ERR_CLASS_MEM_RECOVERED,
          rd_rep_htid,
          rd_rep_att_reg,
          rd_rep_resp_reg,
          lb_la_reg[rd_rep_buf_reg]
      );
    end
  end

  assign rd_err_report = {rd_report_reg, rd_report_valid_reg};

  // ==========================================================================
  // Bookkeeping
  // ==========================================================================
  wire [ TRACKERS-1:0] pick_mask = {TRACKERS{pick_new}} & new_grant;
  wire [ TRACKERS-1:0] drop_mask = {TRACKERS{chk_drop}} & (TRK_ONE << chk_trk_reg);
  wire [ TRACKERS-1:0] issue_mask = {TRACKERS{rd_issue_valid_reg}} & (TRK_ONE << rd_issue_trk);
  wire [ TRACKERS-1:0] new_mask = {TRACKERS{chk_new}} & (TRK_ONE << chk_trk_reg);
  wire [ TRACKERS-1:0] rel_mask = {TRACKERS{rel_valid}} & (TRK_ONE << rel_trk);
  wire [LINE_BUFS-1:0] again_pick_mask = {LINE_BUFS{pick_again}} & again_grant;
  wire [LINE_BUFS-1:0] again_mask = {LINE_BUFS{r1_last && r1_retry}} & (LB_ONE << r1_buf);
  wire [LINE_BUFS-1:0] alloc_mask = {LINE_BUFS{chk_new}} & (LB_ONE << lb_free_idx);
  wire [LINE_BUFS-1:0] ar_open_mask = {LINE_BUFS{arvalid_reg && m_axi_arready}}
                                      & (LB_ONE << arid_reg[LB_W-1:0]);

  // A stray last beat may clear a bit that is already clear, which keeps the
  // open-bit lookup out of this decode
  wire [LINE_BUFS-1:0] r_close_mask = {LINE_BUFS{r_beat && r_to_buf && m_axi_rlast}}
                                      & (LB_ONE << m_axi_rid[LB_W-1:0]);

  assign lb_new_mask = alloc_mask;
  wire                 rel_frees = rel_valid && trk_has_buf_reg[rel_trk];
  wire [LINE_BUFS-1:0] free_mask = ({LINE_BUFS{rel_frees}} & (LB_ONE << trk_buf_reg[rel_trk]))
                                   | ({LINE_BUFS{fin_any}} & (LB_ONE << fin_idx));
  wire [ TRACKERS-1:0] det_mask = {TRACKERS{det_valid}} & (TRK_ONE << det_trk);
  wire                 read_ends = rd_done_valid_reg;

  // Pick a new read only when the pool will have room for it in the check
  // stage, counting a new read already there as issued. A pick into a full
  // pool is dropped after moving the round-robin pointer, and with buffers
  // freeing at a steady rate a tracker can then reach the check stage in a
  // cycle without a free buffer every time.
  wire                 chk_holds_new = chk_valid_reg && !chk_again_reg;
  wire [  READS_W-1:0] reads_held = reads_reg + {{(READS_W - 1) {1'b0}}, chk_holds_new};
  wire                 reads_next = read_ends || (reads_held < MEM_READS[READS_W-1:0]);
  wire                 bufs_next = fin_any || lb_free_two || (lb_free_any && !chk_holds_new);

  assign pool_next = reads_next && bufs_next;

  // The tracker keeps its request up until it hears of the issue
  always @(posedge clk) begin
    if (!rst_n) begin
      rd_busy_reg     <= {TRACKERS{1'b0}};
      trk_has_buf_reg <= {TRACKERS{1'b0}};
      lb_valid_reg    <= {LINE_BUFS{1'b0}};
      lb_again_reg    <= {LINE_BUFS{1'b0}};
      lb_rd_open_reg  <= {LINE_BUFS{1'b0}};
      reads_reg       <= {READS_W{1'b0}};
    end else begin
      rd_busy_reg     <= (rd_busy_reg | pick_mask) & ~drop_mask & ~issue_mask;
      trk_has_buf_reg <= (trk_has_buf_reg & ~rel_mask & ~det_mask) | new_mask;
      lb_valid_reg    <= (lb_valid_reg & ~free_mask) | alloc_mask;
      lb_again_reg    <= ((lb_again_reg & ~again_pick_mask) | again_mask) & ~alloc_mask;
      lb_rd_open_reg  <= (lb_rd_open_reg & ~r_close_mask & ~alloc_mask) | ar_open_mask;
      if (chk_new && !read_ends) begin
        reads_reg <= reads_reg + 1'b1;
      end else if (read_ends && !chk_new) begin
        reads_reg <= reads_reg - 1'b1;
      end
    end
  end

endmodule
