// ============================================================================
// cvh_mem_rd_prop.sv
// Line buffer hold proof of the read unit
// ============================================================================
`include "cvh_defs.vh"
`include "cvh_regs.vh"

module cvh_mem_rd_prop #(
    parameter MEM_READS = 2,
    parameter TRACKERS  = 4,
    parameter LINE_BUFS = 4,
    parameter SF_SETS   = 8,
    parameter LINES     = 4
) (
    input logic clk,
    input logic rst_n,

    // Trackers
    input logic [                  TRACKERS-1:0] trk_rd_req,
    input logic [TRACKERS*$clog2(LINES)-1:0]     trk_tag,
    input logic                                  rel_valid,
    input logic [          $clog2(TRACKERS)-1:0] rel_trk,
    input logic                                  det_valid,
    input logic [          $clog2(TRACKERS)-1:0] det_trk,
    input logic                                  det_need_ack,
    input logic                                  det_hold,
    input logic [           $clog2(SF_SETS)-1:0] det_set,
    input logic [                           3:0] det_way,

    // CompData sender and CompAck decoder
    input logic                                        data_sent_valid,
    input logic [               $clog2(LINE_BUFS)-1:0] data_sent_buf,
    input logic [                  `CVH_RSP_SLOTS-1:0] ack_valid,
    input logic [`CVH_RSP_SLOTS*$clog2(LINE_BUFS)-1:0] ack_buf,

    // Victim hold, failed-line table and control
    input logic                                hold_hit,
    input logic                                flt_look_hit,
    input logic                                poison_all,
    input logic                                init_done,
    input logic [  `CVH_MEM_RETRY_COUNT_W-1:0] ctrl_mem_retry,

    // Memory
    input logic                     m_axi_arready,
    input logic                     m_axi_rvalid,
    input logic [`CVH_AXI_ID_W-1:0] m_axi_rid,
    input logic [  `CVH_DATA_W-1:0] m_axi_rdata,
    input logic [              1:0] m_axi_rresp,
    input logic                     m_axi_rlast
);

  localparam LA_W = `CVH_LA_W;
  localparam TRK_W = $clog2(TRACKERS);
  localparam LB_W = $clog2(LINE_BUFS);
  localparam TAG_W = $clog2(LINES);
  localparam SET_W = $clog2(SF_SETS);
  localparam SLOTS = `CVH_RSP_SLOTS;

  // ==========================================================================
  // Read unit
  // ==========================================================================

  // Lines differ in their low bits only, which keeps the compares small
  logic [TRACKERS*LA_W-1:0] trk_la;

  always_comb begin
    for (int t = 0; t < TRACKERS; t++) begin
      trk_la[t*LA_W+:LA_W] = LA_W'(trk_tag[t*TAG_W+:TAG_W]);
    end
  end

  logic                                 rd_issue_valid;
  logic [                    TRK_W-1:0] rd_issue_trk;
  logic                                 rd_done_valid;
  logic [                    TRK_W-1:0] rd_done_trk;
  logic [            TRACKERS*LB_W-1:0] trk_buf;
  logic [                LINE_BUFS-1:0] lb_data_req;
  logic [    LINE_BUFS*`CVH_CORE_W-1:0] lb_src;
  logic [     LINE_BUFS*`CVH_TXN_W-1:0] lb_txn;
  logic [  LINE_BUFS*`CVH_GSTATE_W-1:0] lb_gstate;
  logic [                LINE_BUFS-1:0] lb_acking;
  logic [                LINE_BUFS-1:0] lb_held;
  logic [           LINE_BUFS*LA_W-1:0] lb_la;
  logic [              LINE_BUFS*6-1:0] lb_wait_flags;
  logic                                 line_hit;
  logic [                     LB_W-1:0] line_idx;
  logic [                         11:0] bw_ways;
  logic                                 res_set_held;
  logic                                 free_hold;
  logic [                    SET_W-1:0] free_set;
  logic [                     LA_W-1:0] hold_la;
  logic                                 lb_wr_valid;
  logic [                       LB_W:0] lb_wr_row;
  logic [              `CVH_DATA_W-1:0] lb_wr_data;
  logic                                 lb_wr_poison;
  logic [           `CVH_ERR_REP_W-1:0] rd_err_report;
  logic                                 m_axi_arvalid;
  logic [            `CVH_AXI_ID_W-1:0] m_axi_arid;
  logic [                `CVH_PA_W-1:0] m_axi_araddr;
  logic [                          7:0] m_axi_arlen;
  logic [                          2:0] m_axi_arsize;
  logic [                          1:0] m_axi_arburst;
  logic                                 m_axi_rready;

  cvh_mem_rd #(
      .MEM_READS(MEM_READS),
      .TRACKERS (TRACKERS),
      .LINE_BUFS(LINE_BUFS),
      .SF_SETS  (SF_SETS)
  ) u_rd (
      .clk            (clk),
      .rst_n          (rst_n),
      .init_done      (init_done),
      .ctrl_mem_retry (ctrl_mem_retry),
      .trk_rd_req     (trk_rd_req),
      .trk_la         (trk_la),
      .rd_issue_valid (rd_issue_valid),
      .rd_issue_trk   (rd_issue_trk),
      .rd_done_valid  (rd_done_valid),
      .rd_done_trk    (rd_done_trk),
      .rel_valid      (rel_valid),
      .rel_trk        (rel_trk),
      .trk_buf        (trk_buf),
      .det_valid      (det_valid),
      .det_trk        (det_trk),
      .det_src        ('0),
      .det_txn        ('0),
      .det_gstate     ('0),
      .det_need_ack   (det_need_ack),
      .det_hold       (det_hold),
      .det_set        (det_set),
      .det_way        (det_way),
      .lb_data_req    (lb_data_req),
      .lb_src         (lb_src),
      .lb_txn         (lb_txn),
      .lb_gstate      (lb_gstate),
      .data_sent_valid(data_sent_valid),
      .data_sent_buf  (data_sent_buf),
      .lb_acking      (lb_acking),
      .ack_valid      (ack_valid),
      .ack_buf        (ack_buf),
      .lb_held        (lb_held),
      .lb_la          (lb_la),
      .lb_wait_flags  (lb_wait_flags),
      .alloc_la       ('0),
      .line_hit       (line_hit),
      .line_idx       (line_idx),
      .bw_set         ('0),
      .bw_ways        (bw_ways),
      .res_set        ('0),
      .res_set_held   (res_set_held),
      .free_hold      (free_hold),
      .free_set       (free_set),
      .hold_la        (hold_la),
      .hold_hit       (hold_hit),
      .flt_look_hit   (flt_look_hit),
      .poison_all     (poison_all),
      .lb_wr_valid    (lb_wr_valid),
      .lb_wr_row      (lb_wr_row),
      .lb_wr_data     (lb_wr_data),
      .lb_wr_poison   (lb_wr_poison),
      .rd_err_report  (rd_err_report),
      .m_axi_arvalid  (m_axi_arvalid),
      .m_axi_arready  (m_axi_arready),
      .m_axi_arid     (m_axi_arid),
      .m_axi_araddr   (m_axi_araddr),
      .m_axi_arlen    (m_axi_arlen),
      .m_axi_arsize   (m_axi_arsize),
      .m_axi_arburst  (m_axi_arburst),
      .m_axi_rvalid   (m_axi_rvalid),
      .m_axi_rready   (m_axi_rready),
      .m_axi_rid      (m_axi_rid),
      .m_axi_rdata    (m_axi_rdata),
      .m_axi_rresp    (m_axi_rresp),
      .m_axi_rlast    (m_axi_rlast)
  );

  // ==========================================================================
  // Environment
  // ==========================================================================

  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
  end

  // Rules of the driving units, asserted on those units in the slice
  cvh_mem_rd_trk_env #(
      .TRACKERS (TRACKERS),
      .LINE_BUFS(LINE_BUFS),
      .ASSUME   (1)
  ) u_trk_env (
      .clk           (clk),
      .rst_n         (rst_n),
      .trk_rd_req    (trk_rd_req),
      .trk_la        (trk_la),
      .rd_issue_valid(rd_issue_valid),
      .rd_issue_trk  (rd_issue_trk),
      .rd_done_valid (rd_done_valid),
      .rd_done_trk   (rd_done_trk),
      .rel_valid     (rel_valid),
      .rel_trk       (rel_trk),
      .det_valid     (det_valid),
      .det_trk       (det_trk),
      .trk_buf       (trk_buf),
      .lb_held       (lb_held)
  );

  cvh_mem_rd_dsend_env #(
      .LINE_BUFS(LINE_BUFS),
      .ASSUME   (1)
  ) u_dsend_env (
      .clk            (clk),
      .rst_n          (rst_n),
      .lb_data_req    (lb_data_req),
      .data_sent_valid(data_sent_valid),
      .data_sent_buf  (data_sent_buf)
  );

  cvh_mem_rd_snoop_env #(
      .LINE_BUFS(LINE_BUFS),
      .ASSUME   (1)
  ) u_snoop_env (
      .clk         (clk),
      .rst_n       (rst_n),
      .lb_acking   (lb_acking),
      .lb_ack_valid(ack_valid),
      .lb_ack_buf  (ack_buf)
  );

  // The memory follows AXI4: an R beat with a read ID answers an accepted AR
  // of that ID, each AR of a line gets two beats and the second carries RLAST
  // (asserted at the memory port by cvh_mem_axi_rd_chk)
  logic [LINE_BUFS-1:0] r_open_reg;
  logic [LINE_BUFS-1:0] r_second_reg;

  wire            r_read = m_axi_rid[`CVH_AXI_ID_W-1] == `CVH_AXI_ID_RD;
  wire [LB_W-1:0] r_buf = m_axi_rid[LB_W-1:0];
  wire            r_beat = m_axi_rvalid && m_axi_rready && r_read;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      r_open_reg   <= '0;
      r_second_reg <= '0;
    end else begin
      if (r_beat) begin
        r_second_reg[r_buf] <= !r_second_reg[r_buf];
        if (m_axi_rlast) r_open_reg[r_buf] <= 1'b0;
      end
      if (m_axi_arvalid && m_axi_arready) r_open_reg[m_axi_arid[LB_W-1:0]] <= 1'b1;
    end
  end

  wire ok_r_id = !r_beat || (m_axi_rid[`CVH_AXI_ID_W-2:LB_W] == '0 && r_open_reg[r_buf]
                             && m_axi_rlast == r_second_reg[r_buf]);

`ifdef FORMAL
  always @(posedge clk) begin
    if (rst_n) m_axi_r_answers : assume (ok_r_id);
  end
`else
  m_axi_r_answers :
  assume property (@(posedge clk) disable iff (!rst_n) ok_r_id);
`endif

  // ==========================================================================
  // Reference of issues and holds
  // ==========================================================================

  // Buffer and line of the last AR accepted, which an issue report names in
  // the next cycle
  logic [LB_W-1:0] ar_buf_reg;
  logic [LA_W-1:0] ar_la_reg;

  // Buffer named by the issue of each tracker's read
  logic [TRACKERS-1:0][LB_W-1:0] model_buf;

  // Each buffer from its hand-off: line, CompAck wanted, CompData sent and
  // CompAck taken
  logic [LINE_BUFS-1:0][LA_W-1:0] model_la;
  logic [LINE_BUFS-1:0]           model_need_ack;
  logic [LINE_BUFS-1:0]           model_sent;
  logic [LINE_BUFS-1:0]           model_acked;
  logic [LINE_BUFS-1:0]           held_reg;
  logic                           det_reg;
  logic [LB_W-1:0]                det_buf_reg;

  logic [LB_W-1:0] det_buf;
  logic [LA_W-1:0] det_la;
  logic [LA_W-1:0] ar_la;
  logic [LINE_BUFS-1:0] ack_mask;

  assign det_buf = trk_buf[det_trk*LB_W+:LB_W];
  assign det_la  = trk_la[det_trk*LA_W+:LA_W];
  assign ar_la   = m_axi_araddr[`CVH_PA_W-1:`CVH_LINE_OFS_W];

  always_comb begin
    ack_mask = '0;
    for (int j = 0; j < SLOTS; j++) begin
      if (ack_valid[j]) ack_mask[ack_buf[j*LB_W+:LB_W]] = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (m_axi_arvalid && m_axi_arready) begin
      ar_buf_reg <= m_axi_arid[LB_W-1:0];
      ar_la_reg  <= ar_la;
    end
    if (rd_issue_valid) model_buf[rd_issue_trk] <= ar_buf_reg;
    for (int b = 0; b < LINE_BUFS; b++) begin
      if (det_valid && det_buf == b) begin
        model_la[b]       <= det_la;
        model_need_ack[b] <= det_need_ack;
        model_sent[b]     <= 1'b0;
        model_acked[b]    <= 1'b0;
      end else begin
        if (data_sent_valid && data_sent_buf == b) model_sent[b] <= 1'b1;
        if (ack_mask[b] && lb_held[b]) model_acked[b] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_reg <= '0;
      det_reg  <= 1'b0;
    end else begin
      held_reg <= lb_held;
      det_reg  <= det_valid;
    end
    det_buf_reg <= det_buf;
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  // An issue names the tracker's line and a buffer that holds nothing
  wire ok_issue = !rd_issue_valid
                  || (ar_la_reg == trk_la[rd_issue_trk*LA_W+:LA_W]
                      && trk_buf[rd_issue_trk*LB_W+:LB_W] == ar_buf_reg && !lb_held[ar_buf_reg]);

  // A hand-off detaches the buffer of the tracker's own read, which holds the
  // tracker's line, and no held buffer has that line already
  logic det_line_held;

  always_comb begin
    det_line_held = 1'b0;
    for (int b = 0; b < LINE_BUFS; b++) begin
      if (lb_held[b] && lb_la[b*LA_W+:LA_W] == det_la) det_line_held = 1'b1;
    end
  end

  wire ok_det_owner = !det_valid
                      || (det_buf == model_buf[det_trk] && !lb_held[det_buf]
                          && lb_la[det_buf*LA_W+:LA_W] == det_la);
  wire ok_det_once = !det_valid || !det_line_held;

  // A buffer is held only from a hand-off to it, keeps its line and frees
  // only after its CompData and, if wanted, its CompAck
  logic hold_start_bad;
  logic hold_line_bad;
  logic hold_end_bad;
  logic data_bad;

  always_comb begin
    hold_start_bad = 1'b0;
    hold_line_bad  = 1'b0;
    hold_end_bad   = 1'b0;
    data_bad       = 1'b0;
    for (int b = 0; b < LINE_BUFS; b++) begin
      if (lb_held[b] && !held_reg[b] && !(det_reg && det_buf_reg == b)) hold_start_bad = 1'b1;
      if (lb_held[b] && lb_la[b*LA_W+:LA_W] != model_la[b]) hold_line_bad = 1'b1;
      if (held_reg[b] && !lb_held[b] && !(model_sent[b] && (model_acked[b] || !model_need_ack[b]))) begin
        hold_end_bad = 1'b1;
      end
      if (lb_data_req[b] && !(lb_held[b] && !model_sent[b])) data_bad = 1'b1;
    end
  end

  wire ok_hold_start = !hold_start_bad;
  wire ok_hold_line  = !hold_line_bad;
  wire ok_hold_end   = !hold_end_bad;
  wire ok_data_held  = !data_bad;

  // While a buffer holds a line no other buffer has it, and an AR of that
  // line names the holder
  logic line_twice;
  logic ar_other;

  always_comb begin
    line_twice = 1'b0;
    ar_other   = 1'b0;
    for (int b = 0; b < LINE_BUFS; b++) begin
      for (int c = 0; c < LINE_BUFS; c++) begin
        if (c != b && lb_held[b] && u_rd.lb_valid_reg[c]
            && lb_la[c*LA_W+:LA_W] == lb_la[b*LA_W+:LA_W]) begin
          line_twice = 1'b1;
        end
      end
      if (lb_held[b] && m_axi_arvalid && ar_la == lb_la[b*LA_W+:LA_W]
          && m_axi_arid[LB_W-1:0] != b) begin
        ar_other = 1'b1;
      end
    end
  end

  wire ok_line_alone = !line_twice;
  wire ok_ar_holder  = !ar_other;

`ifdef FORMAL
  always @(posedge clk) begin
    if (rst_n) begin
      a_issue_line : assert (ok_issue);
      a_det_owner : assert (ok_det_owner);
      a_det_once : assert (ok_det_once);
      a_hold_start : assert (ok_hold_start);
      a_hold_line : assert (ok_hold_line);
      a_hold_until_ack : assert (ok_hold_end);
      a_data_held : assert (ok_data_held);
      a_line_alone : assert (ok_line_alone);
      a_ar_holder : assert (ok_ar_holder);
    end
  end
`else
  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  a_issue_line :
  assert property (ok_issue)
  else $error("%m: issue of tracker %0d names another line or a held buffer", rd_issue_trk);

  a_det_owner :
  assert property (ok_det_owner)
  else $error("%m: tracker %0d detaches buffer %0d, which does not hold its read", det_trk, det_buf);

  a_det_once :
  assert property (ok_det_once)
  else $error("%m: hand-off of line %0h, which a detached buffer holds", det_la);

  a_hold_start :
  assert property (ok_hold_start)
  else $error("%m: a line buffer is held without a hand-off");

  a_hold_line :
  assert property (ok_hold_line)
  else $error("%m: a held line buffer changed its line");

  a_hold_until_ack :
  assert property (ok_hold_end)
  else $error("%m: a held line buffer freed before its CompData or CompAck");

  a_data_held :
  assert property (ok_data_held)
  else $error("%m: CompData asked by a buffer that is not held or has sent");

  a_line_alone :
  assert property (ok_line_alone)
  else $error("%m: another line buffer has the line of a held buffer");

  a_ar_holder :
  assert property (ok_ar_holder)
  else $error("%m: AR of a held line names another buffer");
`endif

  // ==========================================================================
  // Reachability
  // ==========================================================================

  // One buffer through hand-off, CompData, CompAck and free, then a new read
  // of its line issued for any tracker
  localparam [2:0] W_IDLE = 3'd0;
  localparam [2:0] W_HELD = 3'd1;
  localparam [2:0] W_SENT = 3'd2;
  localparam [2:0] W_ACKED = 3'd3;
  localparam [2:0] W_FREE = 3'd4;
  localparam [2:0] W_AGAIN = 3'd5;

  logic [     2:0] watch_reg;
  logic [LB_W-1:0] watch_buf_reg;
  logic [LA_W-1:0] watch_la_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watch_reg <= W_IDLE;
    end else begin
      case (watch_reg)
        W_IDLE:  if (det_valid && det_need_ack) watch_reg <= W_HELD;
        W_HELD:  if (data_sent_valid && data_sent_buf == watch_buf_reg) watch_reg <= W_SENT;
        W_SENT:  if (ack_mask[watch_buf_reg]) watch_reg <= W_ACKED;
        W_ACKED: if (!lb_held[watch_buf_reg]) watch_reg <= W_FREE;
        W_FREE: begin
          if (rd_issue_valid && trk_la[rd_issue_trk*LA_W+:LA_W] == watch_la_reg) watch_reg <= W_AGAIN;
        end
        default: watch_reg <= watch_reg;
      endcase
    end
    if (watch_reg == W_IDLE) begin
      watch_buf_reg <= det_buf;
      watch_la_reg  <= det_la;
    end
  end

  wire two_held = lb_held != '0 && (lb_held & (lb_held - 1'b1)) != '0;
  wire retry_held = (u_rd.lb_again_reg & lb_held) != '0;

`ifdef FORMAL
  always @(posedge clk) begin
    if (rst_n) begin
      c_hold_ack_reuse : cover (watch_reg == W_AGAIN);
      c_two_held : cover (two_held);
      c_retry_held : cover (retry_held);
    end
  end
`else
  c_hold_ack_reuse :
  cover property (@(posedge clk) disable iff (!rst_n) watch_reg == W_AGAIN);

  c_two_held :
  cover property (@(posedge clk) disable iff (!rst_n) two_held);

  c_retry_held :
  cover property (@(posedge clk) disable iff (!rst_n) retry_held);
`endif

  // ==========================================================================
  // Induction invariants
  // ==========================================================================

  // Copies of the unit, the tracker rules and the memory model
  logic [ LINE_BUFS-1:0]           buf_valid;
  logic [ LINE_BUFS-1:0]           buf_det;
  logic [ LINE_BUFS-1:0]           buf_again;
  logic [ LINE_BUFS-1:0]           buf_done;
  logic [ LINE_BUFS-1:0][TRK_W-1:0] buf_trk;
  logic [ LINE_BUFS-1:0][ LA_W-1:0] buf_la;
  logic [ LINE_BUFS-1:0][ LA_W-1:0] handed_la;
  logic [  TRACKERS-1:0]           trk_has_buf;
  logic [  TRACKERS-1:0]           trk_busy;
  logic [  TRACKERS-1:0]           trk_open;
  logic [  TRACKERS-1:0]           trk_issued;
  logic [  TRACKERS-1:0]           trk_done;
  logic [  TRACKERS-1:0][LB_W-1:0] trk_buf_of;
  logic [  TRACKERS-1:0][ LA_W-1:0] open_la;

  assign buf_valid   = u_rd.lb_valid_reg;
  assign buf_det     = u_rd.lb_det_reg;
  assign buf_again   = u_rd.lb_again_reg;
  assign buf_done    = u_rd.lb_done_reg;
  assign trk_has_buf = u_rd.trk_has_buf_reg;
  assign trk_busy    = u_rd.rd_busy_reg;
  assign trk_open    = u_trk_env.open_reg;
  assign trk_issued  = u_trk_env.issued_reg;
  assign trk_done    = u_trk_env.done_reg;

  for (genvar b = 0; b < LINE_BUFS; b++) begin : g_buf_copy
    assign buf_trk[b]   = u_rd.lb_trk_reg[b];
    assign buf_la[b]    = lb_la[b*LA_W+:LA_W];
    assign handed_la[b] = u_trk_env.handed_la_reg[b];
  end

  for (genvar t = 0; t < TRACKERS; t++) begin : g_trk_copy
    assign trk_buf_of[t] = trk_buf[t*LB_W+:LB_W];
    assign open_la[t]    = u_trk_env.open_la_reg[t];
  end

  wire            chk_new_read = u_rd.chk_valid_reg && !u_rd.chk_again_reg;
  wire            chk_retry    = u_rd.chk_valid_reg && u_rd.chk_again_reg;
  wire [TRK_W-1:0] chk_trk     = u_rd.chk_trk_reg;
  wire [ LB_W-1:0] chk_buf     = u_rd.chk_buf_reg;
  wire [ LA_W-1:0] chk_la      = u_rd.chk_la_reg;
  wire [ LB_W-1:0] ar_buf      = m_axi_arid[LB_W-1:0];
  wire            ar_new       = m_axi_arvalid && !u_rd.ar_again_reg;
  wire            issue_pend   = u_rd.rd_issue_valid_reg;
  wire [ LB_W-1:0] issue_buf   = u_rd.rd_issue_buf_reg;
  wire [ LB_W:0]  r1_row       = u_rd.lb_wr_row_reg;
  wire            r1_valid     = u_rd.lb_wr_valid_reg;

  // Each taken buffer is in exactly one step of its read, a free one in none
  logic buf_phase_bad;
  logic buf_owner_bad;
  logic buf_held_bad;
  logic buf_line_bad;

  always_comb begin
    buf_phase_bad = 1'b0;
    buf_owner_bad = 1'b0;
    buf_held_bad  = 1'b0;
    buf_line_bad  = 1'b0;
    for (int b = 0; b < LINE_BUFS; b++) begin
      logic [2:0] steps;
      logic [2:0] busy_steps;
      busy_steps = 3'(buf_again[b]) + 3'(chk_retry && chk_buf == b) + 3'(m_axi_arvalid && ar_buf == b)
                   + 3'(r_open_reg[b]) + 3'(r1_valid && r1_row == {LB_W'(b), 1'b1})
                   + 3'(u_rd.rd_done_valid_reg && u_rd.rd_done_buf_reg == b);
      steps = busy_steps + 3'(buf_done[b]);
      if (buf_valid[b] ? steps != 3'd1 : busy_steps != 3'd0) buf_phase_bad = 1'b1;
      if (!r_open_reg[b] && r_second_reg[b]) buf_phase_bad = 1'b1;
      if (u_rd.lb_rd_open_reg[b] != r_open_reg[b]) buf_phase_bad = 1'b1;
      if (r1_valid && r1_row[LB_W:1] == b && !buf_valid[b]) buf_phase_bad = 1'b1;
      if ((buf_det[b] || buf_again[b]) && !buf_valid[b]) buf_owner_bad = 1'b1;
      if (buf_valid[b] && u_rd.lb_sent_reg[b] && !(buf_det[b] && buf_done[b])) buf_owner_bad = 1'b1;
      if (buf_valid[b] && u_rd.lb_acked_reg[b] && !buf_det[b]) buf_owner_bad = 1'b1;
      if (buf_valid[b] && !buf_det[b]
          && !(trk_has_buf[buf_trk[b]] && trk_buf_of[buf_trk[b]] == b
               && buf_la[b] == open_la[buf_trk[b]])) begin
        buf_owner_bad = 1'b1;
      end
      if (buf_det[b]
          && !(buf_la[b] == model_la[b] && handed_la[b] == buf_la[b]
               && u_rd.lb_need_ack_reg[b] == model_need_ack[b]
               && u_rd.lb_sent_reg[b] == model_sent[b]
               && (!u_rd.lb_acked_reg[b] || (model_acked[b] && model_sent[b])))) begin
        buf_held_bad = 1'b1;
      end
      if (u_snoop_env.acking_reg[b] && !(buf_det[b] && u_rd.lb_need_ack_reg[b] && u_rd.lb_sent_reg[b])) begin
        buf_held_bad = 1'b1;
      end
      for (int c = b + 1; c < LINE_BUFS; c++) begin
        if (buf_valid[b] && buf_valid[c] && buf_la[b] == buf_la[c]) buf_line_bad = 1'b1;
      end
      if (chk_new_read && buf_valid[b] && buf_la[b] == chk_la) buf_line_bad = 1'b1;
    end
  end

  // A tracker holds one buffer from its check stage to its release, and its
  // first AR is reported once
  logic trk_bad;

  always_comb begin
    trk_bad = 1'b0;
    for (int t = 0; t < TRACKERS; t++) begin
      logic in_chk;
      logic token;
      in_chk = chk_new_read && chk_trk == t;
      token  = (ar_new && ar_buf == trk_buf_of[t]) || (issue_pend && issue_buf == trk_buf_of[t]);
      if (trk_has_buf[t]
          && !(buf_valid[trk_buf_of[t]] && !buf_det[trk_buf_of[t]]
               && buf_trk[trk_buf_of[t]] == t && trk_open[t])) begin
        trk_bad = 1'b1;
      end
      if (trk_issued[t] && !(trk_has_buf[t] && model_buf[t] == trk_buf_of[t] && !trk_busy[t])) begin
        trk_bad = 1'b1;
      end
      if (trk_done[t] && !(trk_issued[t] && buf_done[trk_buf_of[t]])) trk_bad = 1'b1;
      if (trk_busy[t] && !(trk_open[t] && !trk_issued[t] && (trk_has_buf[t] != in_chk))) trk_bad = 1'b1;
      if (in_chk && !(trk_busy[t] && !trk_has_buf[t] && chk_la == open_la[t])) trk_bad = 1'b1;
      if (trk_has_buf[t] && !trk_issued[t] && !(trk_busy[t] && token)) trk_bad = 1'b1;
    end
    if (chk_new_read && buf_valid == '1) trk_bad = 1'b1;
    if (chk_retry && !buf_valid[chk_buf]) trk_bad = 1'b1;
    if (chk_retry && chk_la != buf_la[chk_buf]) trk_bad = 1'b1;
    if (m_axi_arvalid && !(buf_valid[ar_buf] && ar_la == buf_la[ar_buf]
                           && m_axi_arid[`CVH_AXI_ID_W-1:LB_W] == '0)) begin
      trk_bad = 1'b1;
    end
    if (ar_new && !(!buf_det[ar_buf] && trk_has_buf[buf_trk[ar_buf]]
                    && trk_buf_of[buf_trk[ar_buf]] == ar_buf && !trk_issued[buf_trk[ar_buf]])) begin
      trk_bad = 1'b1;
    end
    if (issue_pend && !(buf_valid[issue_buf] && !buf_det[issue_buf] && ar_buf_reg == issue_buf
                        && ar_la_reg == buf_la[issue_buf] && trk_has_buf[buf_trk[issue_buf]]
                        && trk_buf_of[buf_trk[issue_buf]] == issue_buf
                        && !trk_issued[buf_trk[issue_buf]])) begin
      trk_bad = 1'b1;
    end
    if (issue_pend && ar_new && ar_buf == issue_buf) trk_bad = 1'b1;
  end

  wire ok_inv_phase = !buf_phase_bad;
  wire ok_inv_owner = !buf_owner_bad;
  wire ok_inv_held  = !buf_held_bad;
  wire ok_inv_lines = !buf_line_bad;
  wire ok_inv_trk   = !trk_bad;

`ifdef FORMAL
  always @(posedge clk) begin
    if (rst_n) begin
      i_phase : assert (ok_inv_phase);
      i_owner : assert (ok_inv_owner);
      i_held : assert (ok_inv_held);
      i_lines : assert (ok_inv_lines);
      i_trk : assert (ok_inv_trk);
    end
  end
`else
  i_phase :
  assert property (@(posedge clk) disable iff (!rst_n) ok_inv_phase);

  i_owner :
  assert property (@(posedge clk) disable iff (!rst_n) ok_inv_owner);

  i_held :
  assert property (@(posedge clk) disable iff (!rst_n) ok_inv_held);

  i_lines :
  assert property (@(posedge clk) disable iff (!rst_n) ok_inv_lines);

  i_trk :
  assert property (@(posedge clk) disable iff (!rst_n) ok_inv_trk);
`endif

endmodule
