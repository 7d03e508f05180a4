// ============================================================================
// cvh_mem_rd_chk.sv
// Read unit and line buffer table checks
// ============================================================================
`include "cvh_defs.vh"
`include "cvh_regs.vh"

module cvh_mem_rd_chk #(
    parameter MEM_READS = 48,
    parameter TRACKERS  = 64,
    parameter LINE_BUFS = 64
) (
    input logic                                        clk,
    input logic                                        rst_n,
    input logic                                        m_axi_arvalid,
    input logic                                        m_axi_arready,
    input logic [                   `CVH_AXI_ID_W-1:0] m_axi_arid,
    input logic [                       `CVH_PA_W-1:0] m_axi_araddr,
    input logic                                        m_axi_rvalid,
    input logic                                        m_axi_rready,
    input logic [                   `CVH_AXI_ID_W-1:0] m_axi_rid,
    input logic                                        m_axi_rlast,
    input logic                                        lb_wr_valid_reg,
    input logic [                 $clog2(LINE_BUFS):0] lb_wr_row_reg,
    input logic [                  `CVH_ERR_REP_W-1:0] rd_err_report,
    input logic                                        chk_issue,
    input logic [                        TRACKERS-1:0] trk_rd_req,
    input logic                                        chk_valid_reg,
    input logic                                        chk_again_reg,
    input logic [                $clog2(TRACKERS)-1:0] chk_trk_reg,
    input logic                                        hold_hit,
    input logic [           $clog2(MEM_READS + 1)-1:0] reads_reg,
    input logic                                        chk_new,
    input logic                                        pick_again,
    input logic [               $clog2(LINE_BUFS)-1:0] lb_free_idx,
    input logic [                       LINE_BUFS-1:0] lb_valid_reg,
    input logic [                       LINE_BUFS-1:0] lb_again_reg,
    input logic [                       LINE_BUFS-1:0] lb_rd_open_reg,
    input logic [                       LINE_BUFS-1:0] lb_flt_reg,
    input logic [                       LINE_BUFS-1:0] lb_det_reg,
    input logic [                       LINE_BUFS-1:0] lb_done_reg,
    input logic [                       LINE_BUFS-1:0] lb_sent_reg,
    input logic [                       LINE_BUFS-1:0] lb_acked_reg,
    input logic [                       LINE_BUFS-1:0] lb_need_ack_reg,
    input logic [             LINE_BUFS*`CVH_LA_W-1:0] lb_la,
    input logic [                        TRACKERS-1:0] trk_has_buf_reg,
    input logic                                        det_valid,
    input logic [                $clog2(TRACKERS)-1:0] det_trk,
    input logic [               $clog2(LINE_BUFS)-1:0] det_buf,
    input logic                                        rd_done_valid_reg,
    input logic [               $clog2(LINE_BUFS)-1:0] rd_done_buf_reg,
    input logic                                        data_sent_valid,
    input logic [               $clog2(LINE_BUFS)-1:0] data_sent_buf,
    input logic [                  `CVH_RSP_SLOTS-1:0] ack_valid,
    input logic [`CVH_RSP_SLOTS*$clog2(LINE_BUFS)-1:0] ack_buf,
    input logic                                        fin_any,
    input logic [               $clog2(LINE_BUFS)-1:0] fin_idx
);

  localparam LB_W = $clog2(LINE_BUFS);
  localparam LA_W = `CVH_LA_W;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // ==========================================================================
  // Read address and reads in flight
  // ==========================================================================
  a_ar_stable :
  assert property (m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid && $stable(
      {m_axi_arid, m_axi_araddr}
  ))
  else $error("%m: AR dropped or changed before ready");

  a_arid_buffer :
  assert property (m_axi_arvalid |-> lb_valid_reg[m_axi_arid[LB_W-1:0]])
  else $error("%m: AR for line buffer %0d, which is free", m_axi_arid[LB_W-1:0]);

  // Reads in flight per buffer, from the AR handshake to the last beat. A
  // beat whose RID names no read in flight is a stray and counts nowhere.
  logic [LINE_BUFS-1:0] open_model;
  int                   ars_open;

  wire [LB_W-1:0] r_buf = m_axi_rid[LB_W-1:0];
  wire            r_named = m_axi_rid[`CVH_AXI_ID_W-1] == `CVH_AXI_ID_RD
                            && int'(m_axi_rid[`CVH_AXI_ID_W-2:0]) < LINE_BUFS;
  wire            r_beat = m_axi_rvalid && m_axi_rready;
  wire            r_known = r_beat && r_named && open_model[r_buf];
  wire            r_stray = r_beat && !r_known;
  wire            ar_take = m_axi_arvalid && m_axi_arready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_model <= '0;
      ars_open   <= 0;
    end else begin
      if (r_known && m_axi_rlast) open_model[r_buf] <= 1'b0;
      if (ar_take) open_model[m_axi_arid[LB_W-1:0]] <= 1'b1;
      ars_open <= ars_open + int'(ar_take) - int'(r_known && m_axi_rlast);
    end
  end

  a_reads_bound :
  assert property (ars_open <= MEM_READS)
  else $error("%m: %0d ARs outstanding", ars_open);

  // A waiting retry enters the check stage within two cycles in which the AR
  // register can move. Cycles of AR back-pressure are not counted.
  localparam RETRY_WAIT_MAX = 2;

  int retry_wait;

  always_ff @(posedge clk) begin
    if (!rst_n || pick_again || lb_again_reg == '0) begin
      retry_wait <= 0;
    end else if (!m_axi_arvalid || m_axi_arready) begin
      retry_wait <= retry_wait + 1;
    end
  end

  a_retry_taken :
  assert property (retry_wait <= RETRY_WAIT_MAX)
  else $error("%m: a read retry has waited %0d cycles for the check stage", retry_wait);

  a_open_model :
  assert property (lb_rd_open_reg == open_model)
  else $error("%m: reads open %b, expected %b", lb_rd_open_reg, open_model);

  // ==========================================================================
  // R beats with no read in flight
  // ==========================================================================
  localparam HTID_W = `CVH_HTID_W;
  localparam [HTID_W-1:0] HTID_LB = {`CVH_HTID_LB, {(HTID_W - 2) {1'b0}}};

  wire [HTID_W-1:0] r_htid = HTID_LB | HTID_W'(r_buf);
  wire [`CVH_ERR_REP_W-1:0] report = rd_err_report;
  wire report_proto = report[`CVH_ERR_REP_VALID]
                      && report[`CVH_ERR_REP_CLASS] == `CVH_ERR_CLASS_PROTO;

  a_beat_written :
  assert property (r_known |=> lb_wr_valid_reg && lb_wr_row_reg == $past({r_buf, m_axi_rlast}))
  else $error("%m: R beat of an open read on line buffer %0d not written", $past(r_buf));

  a_stray_dropped :
  assert property (r_stray |=> !lb_wr_valid_reg)
  else $error("%m: stray R beat with ID %0d written to line buffer %0d", $past(m_axi_rid),
                lb_wr_row_reg[LB_W:1]);

  a_stray_reported :
  assert property (r_stray |-> ##3 report_proto
                   && report[`CVH_ERR_REP_UNIT] == `CVH_ERR_UNIT_MEM_READ
                   && report[`CVH_ERR_REP_COUNT] == 4'd1
                   && report[`CVH_ERR_REP_SYNDROME] == 8'd8
                   && report[`CVH_ERR_REP_HTID_VALID] == $past(r_named, 3)
                   && (!$past(r_named, 3) || report[`CVH_ERR_REP_HTID] == $past(r_htid, 3))
                   && report[`CVH_ERR_REP_WAY] == '0 && !report[`CVH_ERR_REP_BEAT]
                   && report[`CVH_ERR_REP_LA] == '0)
  else $error("%m: stray R beat not recorded as PROTO code 8");

  a_proto_from_stray :
  assert property (report_proto |-> $past(r_stray, 3))
  else $error("%m: PROTO report of the read unit without a stray R beat");

  // Retry and poison state of a buffer move only with its own read
  for (genvar b = 0; b < LINE_BUFS; b++) begin : g_buf_state
    a_retry_from_beat :
    assert property ($rose(lb_again_reg[b]) |->
                     $past(lb_wr_valid_reg && lb_wr_row_reg == {LB_W'(b), 1'b1}))
    else $error("%m: retry of line buffer %0d set without its last beat", b);
  end

  a_flt_at_issue :
  assert property (!$past(chk_issue) |-> $stable(lb_flt_reg))
  else $error("%m: failed-line flag of a line buffer changed outside an issue");

  // ==========================================================================
  // Read wait
  // ==========================================================================

  // A new read reaches the check stage only with room in the pool
  a_pool_room :
  assert property (chk_valid_reg && !chk_again_reg |->
                   int'(reads_reg) < MEM_READS && lb_valid_reg != '1)
  else $error("%m: read of tracker %0d in the check stage with the pool full", chk_trk_reg);

  // New reads issued for other trackers while a tracker's read waits, counted
  // from its request or its last hold-hit drop. Round-robin picks, each with
  // pool room, give one per other tracker plus the read already in the check
  // stage when the request rose.
  localparam READ_WAIT_MAX = TRACKERS;

  logic [TRACKERS-1:0] hold_drop;
  logic [TRACKERS-1:0] issued;
  int                  read_wait[TRACKERS];

  always_comb begin
    hold_drop = '0;
    issued = '0;
    hold_drop[chk_trk_reg] = chk_valid_reg && !chk_again_reg && hold_hit;
    issued[chk_trk_reg] = chk_new;
  end

  always_ff @(posedge clk) begin
    for (int t = 0; t < TRACKERS; t++) begin
      if (!rst_n || !trk_rd_req[t] || hold_drop[t] || issued[t]) begin
        read_wait[t] <= 0;
      end else if (chk_new) begin
        read_wait[t] <= read_wait[t] + 1;
      end
    end
  end

  logic read_wait_over;

  always_comb begin
    read_wait_over = 1'b0;
    for (int t = 0; t < TRACKERS; t++) begin
      if (read_wait[t] > READ_WAIT_MAX) read_wait_over = 1'b1;
    end
  end

  a_read_wait :
  assert property (!read_wait_over)
  else $error("%m: a tracker's read has waited past %0d reads of other trackers", READ_WAIT_MAX);

  // ==========================================================================
  // Buffer life
  // ==========================================================================
  a_alloc_free :
  assert property (chk_new |-> !lb_valid_reg[lb_free_idx])
  else $error("%m: line buffer %0d allocated twice", lb_free_idx);

  a_states_valid :
  assert property (((lb_again_reg | lb_det_reg) & ~lb_valid_reg) == '0)
  else $error("%m: a free line buffer retries or holds a transaction");

  a_free_closed :
  assert property ((lb_rd_open_reg & ~lb_valid_reg) == '0)
  else $error("%m: a free line buffer has a read in flight");

  a_done_once :
  assert property (rd_done_valid_reg |-> lb_valid_reg[rd_done_buf_reg] && !lb_done_reg[rd_done_buf_reg])
  else $error("%m: second read completion for line buffer %0d", rd_done_buf_reg);

  a_det_owner :
  assert property (det_valid |-> trk_has_buf_reg[det_trk] && lb_valid_reg[det_buf] && !lb_det_reg[det_buf])
  else $error("%m: tracker %0d hands off buffer %0d, which it does not own", det_trk, det_buf);

  // The tracker hands off only after its Grant has been accepted, so CompData
  // from a detached buffer never passes its Grant
  a_data_after_handoff :
  assert property (data_sent_valid |-> lb_det_reg[data_sent_buf] && lb_done_reg[data_sent_buf]
                   && !lb_sent_reg[data_sent_buf])
  else $error("%m: CompData of line buffer %0d before its hand-off or twice", data_sent_buf);

  logic ack_stray;

  always_comb begin
    ack_stray = 1'b0;
    for (int j = 0; j < `CVH_RSP_SLOTS; j++) begin
      if (ack_valid[j] && !(lb_det_reg[ack_buf[j*LB_W+:LB_W]] && lb_need_ack_reg[ack_buf[j*LB_W+:LB_W]]))
        ack_stray = 1'b1;
    end
  end

  a_ack_expected :
  assert property (!ack_stray)
  else $error("%m: CompAck accepted for a line buffer that expects none");

  // CompAck only after the buffer's CompData
  logic ack_early;

  always_comb begin
    ack_early = 1'b0;
    for (int j = 0; j < `CVH_RSP_SLOTS; j++) begin
      if (ack_valid[j] && !lb_sent_reg[ack_buf[j*LB_W+:LB_W]]) ack_early = 1'b1;
    end
  end

  a_ack_after_data :
  assert property (!ack_early && (lb_acked_reg & ~lb_sent_reg) == '0)
  else $error("%m: CompAck taken by a line buffer whose CompData has not gone out");

  a_free_finished :
  assert property (fin_any |-> lb_det_reg[fin_idx] && lb_sent_reg[fin_idx]
                   && (lb_acked_reg[fin_idx] || !lb_need_ack_reg[fin_idx]))
  else $error("%m: line buffer %0d freed before its transaction ended", fin_idx);

  // Detached buffers hold different lines
  logic line_clash;

  always_comb begin
    line_clash = 1'b0;
    for (int a = 0; a < LINE_BUFS; a++) begin
      for (int b = a + 1; b < LINE_BUFS; b++) begin
        if (lb_det_reg[a] && lb_det_reg[b] && lb_la[a*LA_W+:LA_W] == lb_la[b*LA_W+:LA_W])
          line_clash = 1'b1;
      end
    end
  end

  a_one_buffer_per_line :
  assert property (!line_clash)
  else $error("%m: two detached line buffers hold one line");

endmodule

bind cvh_mem_rd cvh_mem_rd_chk #(
    .MEM_READS(MEM_READS),
    .TRACKERS (TRACKERS),
    .LINE_BUFS(LINE_BUFS)
) u_mem_rd_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .m_axi_arvalid    (m_axi_arvalid),
    .m_axi_arready    (m_axi_arready),
    .m_axi_arid       (m_axi_arid),
    .m_axi_araddr     (m_axi_araddr),
    .m_axi_rvalid     (m_axi_rvalid),
    .m_axi_rready     (m_axi_rready),
    .m_axi_rid        (m_axi_rid),
    .m_axi_rlast      (m_axi_rlast),
    .lb_wr_valid_reg  (lb_wr_valid_reg),
    .lb_wr_row_reg    (lb_wr_row_reg),
    .rd_err_report    (rd_err_report),
    .chk_issue        (chk_issue),
    .trk_rd_req       (trk_rd_req),
    .chk_valid_reg    (chk_valid_reg),
    .chk_again_reg    (chk_again_reg),
    .chk_trk_reg      (chk_trk_reg),
    .hold_hit         (hold_hit),
    .reads_reg        (reads_reg),
    .chk_new          (chk_new),
    .pick_again       (pick_again),
    .lb_free_idx      (lb_free_idx),
    .lb_valid_reg     (lb_valid_reg),
    .lb_again_reg     (lb_again_reg),
    .lb_rd_open_reg   (lb_rd_open_reg),
    .lb_flt_reg       (lb_flt_reg),
    .lb_det_reg       (lb_det_reg),
    .lb_done_reg      (lb_done_reg),
    .lb_sent_reg      (lb_sent_reg),
    .lb_acked_reg     (lb_acked_reg),
    .lb_need_ack_reg  (lb_need_ack_reg),
    .lb_la            (lb_la),
    .trk_has_buf_reg  (trk_has_buf_reg),
    .det_valid        (det_valid),
    .det_trk          (det_trk),
    .det_buf          (det_buf),
    .rd_done_valid_reg(rd_done_valid_reg),
    .rd_done_buf_reg  (rd_done_buf_reg),
    .data_sent_valid  (data_sent_valid),
    .data_sent_buf    (data_sent_buf),
    .ack_valid        (ack_valid),
    .ack_buf          (ack_buf),
    .fin_any          (fin_any),
    .fin_idx          (fin_idx)
);
