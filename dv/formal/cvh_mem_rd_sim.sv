// ============================================================================
// cvh_mem_rd_sim.sv
// Random simulation of the line buffer hold wrapper
// ============================================================================
`include "cvh_defs.vh"
`include "cvh_regs.vh"

// Models of the trackers, the CompData sender, the CompAck decoder and the
// memory drive the wrapper within its assumptions, which Verilator checks as
// assertions. Reset is pulsed every EPOCH cycles.
module cvh_mem_rd_sim #(
    parameter CYCLES = 20000,
    parameter EPOCH  = 500,
    parameter SEED   = 3
);

  localparam TRACKERS = 4;
  localparam LINE_BUFS = 4;
  localparam LINES = 4;
  localparam TRK_W = 2;
  localparam LB_W = 2;
  localparam TAG_W = 2;
  localparam SLOTS = `CVH_RSP_SLOTS;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   cycle = 0;
  int   seed_state = SEED;

  always #5 clk = ~clk;

  function automatic int unsigned draw(input int unsigned range);
    return $unsigned($random(seed_state)) % range;
  endfunction

  // ==========================================================================
  // Wrapper
  // ==========================================================================

  logic [        TRACKERS-1:0] trk_rd_req;
  logic [  TRACKERS*TAG_W-1:0] trk_tag;
  logic                        rel_valid;
  logic [           TRK_W-1:0] rel_trk;
  logic                        det_valid;
  logic [           TRK_W-1:0] det_trk;
  logic                        det_need_ack;
  logic                        det_hold;
  logic [                 2:0] det_set;
  logic [                 3:0] det_way;
  logic                        data_sent_valid;
  logic [            LB_W-1:0] data_sent_buf;
  logic [           SLOTS-1:0] ack_valid;
  logic [      SLOTS*LB_W-1:0] ack_buf;
  logic                        hold_hit;
  logic                        flt_look_hit;
  logic                        poison_all;
  logic                        init_done;
  logic [`CVH_MEM_RETRY_COUNT_W-1:0] ctrl_mem_retry;
  logic                        m_axi_arready;
  logic                        m_axi_rvalid;
  logic [   `CVH_AXI_ID_W-1:0] m_axi_rid;
  logic [     `CVH_DATA_W-1:0] m_axi_rdata;
  logic [                 1:0] m_axi_rresp;
  logic                        m_axi_rlast;

  cvh_mem_rd_prop #(
      .MEM_READS(2),
      .TRACKERS (TRACKERS),
      .LINE_BUFS(LINE_BUFS),
      .SF_SETS  (8),
      .LINES    (LINES)
  ) u_prop (
      .clk            (clk),
      .rst_n          (rst_n),
      .trk_rd_req     (trk_rd_req),
      .trk_tag        (trk_tag),
      .rel_valid      (rel_valid),
      .rel_trk        (rel_trk),
      .det_valid      (det_valid),
      .det_trk        (det_trk),
      .det_need_ack   (det_need_ack),
      .det_hold       (det_hold),
      .det_set        (det_set),
      .det_way        (det_way),
      .data_sent_valid(data_sent_valid),
      .data_sent_buf  (data_sent_buf),
      .ack_valid      (ack_valid),
      .ack_buf        (ack_buf),
      .hold_hit       (hold_hit),
      .flt_look_hit   (flt_look_hit),
      .poison_all     (poison_all),
      .init_done      (init_done),
      .ctrl_mem_retry (ctrl_mem_retry),
      .m_axi_arready  (m_axi_arready),
      .m_axi_rvalid   (m_axi_rvalid),
      .m_axi_rid      (m_axi_rid),
      .m_axi_rdata    (m_axi_rdata),
      .m_axi_rresp    (m_axi_rresp),
      .m_axi_rlast    (m_axi_rlast)
  );

  // ==========================================================================
  // Tracker model
  // ==========================================================================

  // A transaction asks for a read, waits for its issue, then either hands
  // off at any time or releases once the read has completed. A hand-off is
  // followed by the release of the same tracker in the next cycle.
  localparam [2:0] T_IDLE = 3'd0;
  localparam [2:0] T_REQ = 3'd1;
  localparam [2:0] T_ISSUED = 3'd2;
  localparam [2:0] T_DONE = 3'd3;
  localparam [2:0] T_DETACHED = 3'd4;

  logic [2:0] trk_state[TRACKERS];
  logic       rel_after_det;
  logic [TRK_W-1:0] rel_after_trk;

  function automatic logic line_free(input int t, input logic [TAG_W-1:0] tag);
    for (int u = 0; u < TRACKERS; u++) begin
      if (u != t && (trk_state[u] != T_IDLE || trk_rd_req[u]) && trk_tag[u*TAG_W+:TAG_W] == tag) begin
        return 1'b0;
      end
    end
    for (int b = 0; b < LINE_BUFS; b++) begin
      if (u_prop.lb_held[b] && u_prop.u_trk_env.handed_la_reg[b] == `CVH_LA_W'(tag)) return 1'b0;
    end
    return 1'b1;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int t = 0; t < TRACKERS; t++) trk_state[t] <= T_IDLE;
    end else begin
      for (int t = 0; t < TRACKERS; t++) begin
        if (trk_rd_req[t] && trk_state[t] == T_IDLE) trk_state[t] <= T_REQ;
        if (u_prop.rd_issue_valid && u_prop.rd_issue_trk == t) trk_state[t] <= T_ISSUED;
        if (u_prop.rd_done_valid && u_prop.rd_done_trk == t) trk_state[t] <= T_DONE;
        if (det_valid && det_trk == t) trk_state[t] <= T_DETACHED;
        if (rel_valid && rel_trk == t) trk_state[t] <= T_IDLE;
      end
    end
  end

  // ==========================================================================
  // Stimulus
  // ==========================================================================

  initial begin
    trk_rd_req      = '0;
    trk_tag         = '0;
    rel_valid       = 1'b0;
    rel_trk         = '0;
    det_valid       = 1'b0;
    det_trk         = '0;
    det_need_ack    = 1'b0;
    det_hold        = 1'b0;
    det_set         = '0;
    det_way         = '0;
    data_sent_valid = 1'b0;
    data_sent_buf   = '0;
    ack_valid       = '0;
    ack_buf         = '0;
    hold_hit        = 1'b0;
    flt_look_hit    = 1'b0;
    poison_all      = 1'b0;
    init_done       = 1'b0;
    ctrl_mem_retry  = '0;
    m_axi_arready   = 1'b0;
    m_axi_rvalid    = 1'b0;
    m_axi_rid       = '0;
    m_axi_rdata     = '0;
    m_axi_rresp     = '0;
    m_axi_rlast     = 1'b0;
    rel_after_det   = 1'b0;
    rel_after_trk   = '0;
  end

  always @(negedge clk) begin
    logic [LINE_BUFS-1:0] open_reads;
    int pick;
    cycle <= cycle + 1;
    rst_n <= (cycle % EPOCH) >= 3;
    if ((cycle % EPOCH) < 3) begin
      ctrl_mem_retry = `CVH_MEM_RETRY_COUNT_W'(draw(3));
      rel_after_det  = 1'b0;
    end

    // Trackers: the release after a hand-off goes first
    rel_valid = 1'b0;
    det_valid = 1'b0;
    if (rel_after_det) begin
      rel_valid     = 1'b1;
      rel_trk       = rel_after_trk;
      rel_after_det = 1'b0;
    end
    for (int t = 0; t < TRACKERS; t++) begin
      case (trk_state[t])
        T_IDLE: begin
          if (!trk_rd_req[t] && draw(4) == 0) begin
            logic [TAG_W-1:0] tag;
            tag = TAG_W'(draw(LINES));
            if (line_free(t, tag)) begin
              trk_tag[t*TAG_W+:TAG_W] = tag;
              trk_rd_req[t] = 1'b1;
            end
          end else if (!trk_rd_req[t] && !rel_valid && draw(16) == 0) begin
            rel_valid = 1'b1;
            rel_trk   = TRK_W'(t);
          end
        end
        T_ISSUED, T_DONE: begin
          trk_rd_req[t] = 1'b0;
          if (!det_valid && draw(6) == 0 && !(rel_valid && rel_trk == t)) begin
            det_valid     = 1'b1;
            det_trk       = TRK_W'(t);
            det_need_ack  = draw(4) != 0;
            det_hold      = draw(2) != 0;
            det_set       = 3'(draw(8));
            det_way       = 4'(draw(12));
            rel_after_det = 1'b1;
            rel_after_trk = TRK_W'(t);
          end else if (trk_state[t] == T_DONE && !rel_valid && draw(6) == 0) begin
            rel_valid = 1'b1;
            rel_trk   = TRK_W'(t);
          end
        end
        default: trk_rd_req[t] = trk_rd_req[t];
      endcase
    end

    // CompData sender and CompAck decoder
    data_sent_valid = 1'b0;
    pick = int'(draw(LINE_BUFS));
    if (u_prop.lb_data_req[pick] && draw(3) == 0) begin
      data_sent_valid = 1'b1;
      data_sent_buf   = LB_W'(pick);
    end
    for (int j = 0; j < SLOTS; j++) begin
      ack_buf[j*LB_W+:LB_W] = LB_W'(draw(LINE_BUFS));
      ack_valid[j] = u_prop.u_snoop_env.acking_reg[ack_buf[j*LB_W+:LB_W]] && draw(4) == 0;
    end

    // Memory: one R beat of any open read a cycle, some with SLVERR
    m_axi_arready = draw(3) != 0;
    open_reads = u_prop.r_open_reg;
    pick = int'(draw(LINE_BUFS));
    m_axi_rvalid = open_reads[pick] && draw(2) == 0;
    m_axi_rid    = {`CVH_AXI_ID_RD, (`CVH_AXI_ID_W - 1 - LB_W)'(0), LB_W'(pick)};
    m_axi_rlast  = u_prop.r_second_reg[pick];
    m_axi_rresp  = draw(8) == 0 ? `CVH_AXI_RESP_SLVERR : `CVH_AXI_RESP_OKAY;
    m_axi_rdata  = {8{32'($random(seed_state))}};

    // Holds and flags
    hold_hit     = draw(5) == 0;
    flt_look_hit = draw(8) == 0;
    poison_all   = draw(32) == 0;
    init_done    = rst_n && (cycle % EPOCH) >= 6;
  end

  // ==========================================================================
  // Events and end of run
  // ==========================================================================

  int issues = 0;
  int detaches = 0;
  int sent = 0;
  int acked_frees = 0;
  int retries = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (u_prop.rd_issue_valid) issues++;
      if (det_valid) detaches++;
      if (data_sent_valid) sent++;
      if (u_prop.u_rd.pick_again) retries++;
      for (int b = 0; b < LINE_BUFS; b++) begin
        if (u_prop.held_reg[b] && !u_prop.lb_held[b] && u_prop.model_need_ack[b]) acked_frees++;
      end
    end
    if (cycle == CYCLES) begin
      $display("issues %0d, hand-offs %0d, CompData %0d, frees after CompAck %0d, retries %0d",
               issues, detaches, sent, acked_frees, retries);
      if (issues == 0 || detaches == 0 || sent == 0 || acked_frees == 0 || retries == 0) begin
        $display("FAIL: an event was not reached in %0d cycles", CYCLES);
        $fatal(1);
      end
      $display("PASS: %0d cycles, no assertion failed", CYCLES);
      $finish;
    end
  end

endmodule
