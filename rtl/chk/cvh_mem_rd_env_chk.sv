// ============================================================================
// cvh_mem_rd_env_chk.sv
// Read unit input rules of its driving units
// ============================================================================
`include "cvh_defs.vh"

// Each module holds the rules that one unit keeps on the inputs of cvh_mem_rd.
// The binds below assert them on the driving unit. The proof wrapper of the
// read unit instantiates the same modules with ASSUME set, so every rule is
// written once and used as an assumption only there.

// ============================================================================
// Tracker: read requests, releases and hand-offs
// ============================================================================
module cvh_mem_rd_trk_env #(
    parameter TRACKERS  = 64,
    parameter LINE_BUFS = 64,
    parameter ASSUME    = 0
) (
    input logic                                  clk,
    input logic                                  rst_n,
    input logic [                  TRACKERS-1:0] trk_rd_req,
    input logic [        TRACKERS*`CVH_LA_W-1:0] trk_la,
    input logic                                  rd_issue_valid,
    input logic [          $clog2(TRACKERS)-1:0] rd_issue_trk,
    input logic                                  rd_done_valid,
    input logic [          $clog2(TRACKERS)-1:0] rd_done_trk,
    input logic                                  rel_valid,
    input logic [          $clog2(TRACKERS)-1:0] rel_trk,
    input logic                                  det_valid,
    input logic [          $clog2(TRACKERS)-1:0] det_trk,
    input logic [TRACKERS*$clog2(LINE_BUFS)-1:0] trk_buf,
    input logic [                 LINE_BUFS-1:0] lb_held
);

  localparam LA_W = `CVH_LA_W;
  localparam LB_W = $clog2(LINE_BUFS);

  // Read of the current transaction of each tracker
  logic [TRACKERS-1:0] open_reg;
  logic [TRACKERS-1:0] issued_reg;
  logic [TRACKERS-1:0] done_reg;
  logic [    LA_W-1:0] open_la_reg  [TRACKERS];

  // Line handed to each buffer at its last hand-off
  logic [    LA_W-1:0] handed_la_reg[LINE_BUFS];

  logic [TRACKERS-1:0] ends;
  logic [TRACKERS-1:0] issues;
  logic [TRACKERS-1:0] dones;
  logic [    LB_W-1:0] det_buf;

  always_comb begin
    ends    = '0;
    issues  = '0;
    dones   = '0;
    det_buf = trk_buf[det_trk*LB_W+:LB_W];
    if (rel_valid) ends[rel_trk] = 1'b1;
    if (det_valid) ends[det_trk] = 1'b1;
    if (rd_issue_valid) issues[rd_issue_trk] = 1'b1;
    if (rd_done_valid) dones[rd_done_trk] = 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_reg   <= '0;
      issued_reg <= '0;
      done_reg   <= '0;
    end else begin
      open_reg   <= (open_reg | trk_rd_req) & ~ends;
      issued_reg <= (issued_reg | issues) & ~ends;
      done_reg   <= (done_reg | dones) & ~ends;
    end
  end

  always_ff @(posedge clk) begin
    for (int t = 0; t < TRACKERS; t++) begin
      if (!open_reg[t]) open_la_reg[t] <= trk_la[t*LA_W+:LA_W];
    end
    if (det_valid) handed_la_reg[det_buf] <= trk_la[det_trk*LA_W+:LA_W];
  end

  // A tracker asks for one read per transaction and keeps its line until the
  // transaction ends. It asks only for a line that no other tracker reads and
  // no buffer it handed off still holds.
  logic req_again;
  logic la_moved;
  logic line_shared;

  always_comb begin
    req_again   = 1'b0;
    la_moved    = 1'b0;
    line_shared = 1'b0;
    for (int t = 0; t < TRACKERS; t++) begin
      if (trk_rd_req[t] && issued_reg[t]) req_again = 1'b1;
      if (open_reg[t] && trk_la[t*LA_W+:LA_W] != open_la_reg[t]) la_moved = 1'b1;
      if (trk_rd_req[t]) begin
        for (int u = 0; u < TRACKERS; u++) begin
          if (u != t && (open_reg[u] || trk_rd_req[u])
              && trk_la[u*LA_W+:LA_W] == trk_la[t*LA_W+:LA_W]) begin
            line_shared = 1'b1;
          end
        end
        for (int b = 0; b < LINE_BUFS; b++) begin
          if (lb_held[b] && handed_la_reg[b] == trk_la[t*LA_W+:LA_W]) line_shared = 1'b1;
        end
      end
    end
  end

  // A transaction with a read is released only once the read has completed,
  // a hand-off needs an issued read, and a tracker is never released in its
  // own hand-off cycle
  wire rel_early = rel_valid && !done_reg[rel_trk] && (open_reg[rel_trk] || trk_rd_req[rel_trk]);
  wire det_early = det_valid && !issued_reg[det_trk];
  wire det_rel   = det_valid && rel_valid && det_trk == rel_trk;

  wire ok_req_once = !req_again;
  wire ok_la_kept  = !la_moved;
  wire ok_req_line = !line_shared;
  wire ok_rel_read = !rel_early;
  wire ok_det_read = !det_early && !det_rel;

`ifdef FORMAL
  always @(posedge clk) begin
    if (rst_n) begin
      if (ASSUME) begin
        m_trk_req_once : assume (ok_req_once);
        m_trk_la_kept : assume (ok_la_kept);
        m_trk_req_line : assume (ok_req_line);
        m_trk_rel_read : assume (ok_rel_read);
        m_trk_det_read : assume (ok_det_read);
      end else begin
        a_trk_req_once : assert (ok_req_once);
        a_trk_la_kept : assert (ok_la_kept);
        a_trk_req_line : assert (ok_req_line);
        a_trk_rel_read : assert (ok_rel_read);
        a_trk_det_read : assert (ok_det_read);
      end
    end
  end
`else
  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  if (ASSUME) begin : g_assume
    m_trk_req_once :
    assume property (ok_req_once);
    m_trk_la_kept :
    assume property (ok_la_kept);
    m_trk_req_line :
    assume property (ok_req_line);
    m_trk_rel_read :
    assume property (ok_rel_read);
    m_trk_det_read :
    assume property (ok_det_read);
  end else begin : g_assert
    a_trk_req_once :
    assert property (ok_req_once)
    else $error("%m: a tracker asks for a second read in one transaction");

    a_trk_la_kept :
    assert property (ok_la_kept)
    else $error("%m: a tracker line changed while its read is open");

    a_trk_req_line :
    assert property (ok_req_line)
    else $error("%m: read asked for a line that another tracker or a detached buffer holds");

    a_trk_rel_read :
    assert property (ok_rel_read)
    else $error("%m: tracker %0d released before its read completed", rel_trk);

    a_trk_det_read :
    assert property (ok_det_read)
    else $error("%m: tracker %0d hands off without an issued read or in its release", det_trk);
  end
`endif

endmodule

// ============================================================================
// CompData sender: data sent reports
// ============================================================================
module cvh_mem_rd_dsend_env #(
    parameter LINE_BUFS = 64,
    parameter ASSUME    = 0
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic [        LINE_BUFS-1:0] lb_data_req,
    input logic                         data_sent_valid,
    input logic [$clog2(LINE_BUFS)-1:0] data_sent_buf
);

  // Sent is reported only for a buffer that still asks for its CompData
  wire ok_sent_asked = !data_sent_valid || lb_data_req[data_sent_buf];

`ifdef FORMAL
  always @(posedge clk) begin
    if (rst_n) begin
      if (ASSUME) begin
        m_dsend_sent_asked : assume (ok_sent_asked);
      end else begin
        a_dsend_sent_asked : assert (ok_sent_asked);
      end
    end
  end
`else
  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  if (ASSUME) begin : g_assume
    m_dsend_sent_asked :
    assume property (ok_sent_asked);
  end else begin : g_assert
    a_dsend_sent_asked :
    assert property (ok_sent_asked)
    else $error("%m: CompData sent for line buffer %0d, which asks for none", data_sent_buf);
  end
`endif

endmodule

// ============================================================================
// Response decoder: CompAck of a line buffer
// ============================================================================
module cvh_mem_rd_snoop_env #(
    parameter LINE_BUFS = 64,
    parameter ASSUME    = 0
) (
    input logic                                        clk,
    input logic                                        rst_n,
    input logic [                       LINE_BUFS-1:0] lb_acking,
    input logic [                  `CVH_RSP_SLOTS-1:0] lb_ack_valid,
    input logic [`CVH_RSP_SLOTS*$clog2(LINE_BUFS)-1:0] lb_ack_buf
);

  localparam LB_W = $clog2(LINE_BUFS);

  // The decoder registers the CompAck, so it answers lb_acking of the cycle
  // before
  logic [LINE_BUFS-1:0] acking_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      acking_reg <= '0;
    end else begin
      acking_reg <= lb_acking;
    end
  end

  logic ack_stray;

  always_comb begin
    ack_stray = 1'b0;
    for (int j = 0; j < `CVH_RSP_SLOTS; j++) begin
      if (lb_ack_valid[j] && !acking_reg[lb_ack_buf[j*LB_W+:LB_W]]) ack_stray = 1'b1;
    end
  end

  wire ok_ack_asked = !ack_stray;

`ifdef FORMAL
  always @(posedge clk) begin
    if (rst_n) begin
      if (ASSUME) begin
        m_snoop_ack_asked : assume (ok_ack_asked);
      end else begin
        a_snoop_ack_asked : assert (ok_ack_asked);
      end
    end
  end
`else
  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  if (ASSUME) begin : g_assume
    m_snoop_ack_asked :
    assume property (ok_ack_asked);
  end else begin : g_assert
    a_snoop_ack_asked :
    assert property (ok_ack_asked)
    else $error("%m: CompAck passed to a line buffer that did not expect one");
  end
`endif

endmodule

// ============================================================================
// Binds
// ============================================================================
`ifndef FORMAL
bind cvh_tracker cvh_mem_rd_trk_env #(
    .TRACKERS (TRACKERS),
    .LINE_BUFS(LINE_BUFS)
) u_mem_rd_trk_env (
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

bind cvh_dsend cvh_mem_rd_dsend_env #(
    .LINE_BUFS(LINE_BUFS)
) u_mem_rd_dsend_env (
    .clk            (clk),
    .rst_n          (rst_n),
    .lb_data_req    (lb_data_req),
    .data_sent_valid(data_sent_valid),
    .data_sent_buf  (data_sent_buf)
);

bind cvh_snoop cvh_mem_rd_snoop_env #(
    .LINE_BUFS(LINE_BUFS)
) u_mem_rd_snoop_env (
    .clk         (clk),
    .rst_n       (rst_n),
    .lb_acking   (lb_acking),
    .lb_ack_valid(lb_ack_valid),
    .lb_ack_buf  (lb_ack_buf)
);
`endif
