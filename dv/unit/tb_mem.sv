// ============================================================================
// tb_mem.sv
// Unit testbench of memory retries and the failed-line table
// ============================================================================
`include "cvh_defs.vh"
`include "cvh_regs.vh"

module tb_mem #(
    parameter MEM_READS = 4
);

  localparam TRACKERS = 4;
  localparam LINE_BUFS = 4;
  localparam VICTIMS = 4;
  localparam LB_W = $clog2(LINE_BUFS);
  localparam TRK_W = $clog2(TRACKERS);
  localparam VIC_W = $clog2(VICTIMS);
  localparam SF_SETS = 256;
  localparam SET_W = $clog2(SF_SETS);
  localparam LA_W = `CVH_LA_W;
  localparam REP_W = `CVH_ERR_REP_W;
  localparam [1:0] OKAY = 2'b00;
  localparam [1:0] SLVERR = 2'b10;
  localparam [1:0] DECERR = 2'b11;

  // Expected codes, from the specification
  localparam C_MEM_RECOVERED = 4;
  localparam C_MEM_RD_FAIL = 5;
  localparam C_MEM_WR_FAIL = 6;
  localparam C_FLT_FULL = 7;
  localparam U_MEM_READ = 4;
  localparam U_MEM_WRITE = 5;
  localparam C_PROTO = 8;
  localparam PROTO_STRAY_R = 8;

  // ==========================================================================
  // Design under test
  // ==========================================================================

  logic clk = 1'b0;
  logic rst_n;
  logic [3:0] mem_retry;
  logic [TRACKERS-1:0] trk_rd_req;
  logic [TRACKERS*LA_W-1:0] trk_la;
  wire rd_issue_valid;
  wire [TRK_W-1:0] rd_issue_trk;
  wire rd_done_valid;
  wire [TRK_W-1:0] rd_done_trk;
  logic rel_valid;
  logic [TRK_W-1:0] rel_trk;
  wire [TRACKERS*LB_W-1:0] trk_buf;
  logic det_valid;
  logic [TRK_W-1:0] det_trk;
  logic det_need_ack;
  logic det_hold;
  logic [SET_W-1:0] det_set;
  logic [3:0] det_way;
  wire [LINE_BUFS-1:0] lb_data_req;
  wire [LINE_BUFS*`CVH_CORE_W-1:0] lb_src;
  wire [LINE_BUFS*`CVH_TXN_W-1:0] lb_txn;
  wire [LINE_BUFS*`CVH_GSTATE_W-1:0] lb_gstate;
  logic data_sent_valid;
  logic [LB_W-1:0] data_sent_buf;
  wire [LINE_BUFS-1:0] lb_acking;
  logic [`CVH_RSP_SLOTS-1:0] lb_ack_valid;
  logic [`CVH_RSP_SLOTS*LB_W-1:0] lb_ack_buf;
  wire [LINE_BUFS-1:0] lb_held;
  wire [LINE_BUFS*LA_W-1:0] lb_la;
  wire [LINE_BUFS*6-1:0] lb_wait_flags;
  logic [LA_W-1:0] alloc_la;
  wire lb_line_hit;
  wire [LB_W-1:0] lb_line_idx;
  logic [SET_W-1:0] bw_set;
  wire [11:0] lb_bw_ways;
  wire lb_set_held;
  wire lb_free_hold;
  wire [SET_W-1:0] lb_free_set;
  wire [LA_W-1:0] hold_la;
  wire lb_wr_valid;
  wire [LB_W:0] lb_wr_row;
  wire [`CVH_DATA_W-1:0] lb_wr_data;
  wire lb_wr_poison;
  logic [VICTIMS-1:0] vic_wr_req;
  logic [VICTIMS*LA_W-1:0] vic_la;
  wire wr_issue_valid;
  wire [VIC_W-1:0] wr_issue_vic;
  wire wr_done_valid;
  wire [VIC_W-1:0] wr_done_vic;
  wire [1:0] wr_done_resp;
  wire wr_done_retry;
  wire vd_rd_valid;
  wire [VIC_W:0] vd_rd_row;
  logic [2:0] vd_pipe;
  wire [LA_W-1:0] vd_rd_la;
  wire [REP_W-1:0] rd_err_report;
  wire [REP_W-1:0] wr_err_report;
  wire status_poison_all;
  wire [3:0] status_flt_used;
  wire awvalid, wvalid, bready, arvalid, rready, wlast, wuser;
  wire [6:0] awid, arid;
  wire [47:0] awaddr, araddr;
  wire [7:0] awlen, arlen;
  wire [2:0] awsize, arsize;
  wire [1:0] awburst, arburst;
  wire [255:0] wdata;
  wire [31:0] wstrb;
  logic bvalid;
  logic [6:0] bid;
  logic [1:0] bresp;
  logic rvalid;
  logic [6:0] rid;
  logic [255:0] rdata;
  logic [1:0] rresp;
  logic rlast;

  always #5 clk = ~clk;

  cvh_mem #(
      .MEM_READS(MEM_READS),
      .TRACKERS (TRACKERS),
      .LINE_BUFS(LINE_BUFS),
      .VICTIMS  (VICTIMS),
      .SF_SETS  (SF_SETS)
  ) dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .init_done        (1'b1),
      .ctrl_mem_retry   (mem_retry),
      .trk_rd_req       (trk_rd_req),
      .trk_la           (trk_la),
      .rd_issue_valid   (rd_issue_valid),
      .rd_issue_trk     (rd_issue_trk),
      .rd_done_valid    (rd_done_valid),
      .rd_done_trk      (rd_done_trk),
      .rel_valid        (rel_valid),
      .rel_trk          (rel_trk),
      .trk_buf          (trk_buf),
      .det_valid        (det_valid),
      .det_trk          (det_trk),
      .det_src          (5'd9),
      .det_txn          (8'h5a),
      .det_gstate       (`CVH_GSTATE_W'(2)),
      .det_need_ack     (det_need_ack),
      .det_hold         (det_hold),
      .det_set          (det_set),
      .det_way          (det_way),
      .lb_data_req      (lb_data_req),
      .lb_src           (lb_src),
      .lb_txn           (lb_txn),
      .lb_gstate        (lb_gstate),
      .data_sent_valid  (data_sent_valid),
      .data_sent_buf    (data_sent_buf),
      .lb_acking        (lb_acking),
      .lb_ack_valid     (lb_ack_valid),
      .lb_ack_buf       (lb_ack_buf),
      .lb_held          (lb_held),
      .lb_la            (lb_la),
      .lb_wait_flags    (lb_wait_flags),
      .alloc_la         (alloc_la),
      .lb_line_hit      (lb_line_hit),
      .lb_line_idx      (lb_line_idx),
      .bw_set           (bw_set),
      .lb_bw_ways       (lb_bw_ways),
      .res_set          (bw_set),
      .lb_set_held      (lb_set_held),
      .lb_free_hold     (lb_free_hold),
      .lb_free_set      (lb_free_set),
      .hold_la          (hold_la),
      .hold_hit         (1'b0),
      .lb_wr_valid      (lb_wr_valid),
      .lb_wr_row        (lb_wr_row),
      .lb_wr_data       (lb_wr_data),
      .lb_wr_poison     (lb_wr_poison),
      .vic_wr_req       (vic_wr_req),
      .vic_la           (vic_la),
      .wr_issue_valid   (wr_issue_valid),
      .wr_issue_vic     (wr_issue_vic),
      .wr_done_valid    (wr_done_valid),
      .wr_done_vic      (wr_done_vic),
      .wr_done_resp     (wr_done_resp),
      .wr_done_retry    (wr_done_retry),
      .vd_rd_valid      (vd_rd_valid),
      .vd_rd_row        (vd_rd_row),
      .vd_rd_data_valid (vd_pipe[1]),
      .vd_rd_data       ('0),
      .vd_rd_poison     (1'b0),
      .vd_rd_la         (vd_rd_la),
      .rd_err_report    (rd_err_report),
      .wr_err_report    (wr_err_report),
      .status_poison_all(status_poison_all),
      .status_flt_used  (status_flt_used),
      .m_axi_awvalid    (awvalid),
      .m_axi_awready    (1'b1),
      .m_axi_awid       (awid),
      .m_axi_awaddr     (awaddr),
      .m_axi_awlen      (awlen),
      .m_axi_awsize     (awsize),
      .m_axi_awburst    (awburst),
      .m_axi_wvalid     (wvalid),
      .m_axi_wready     (1'b1),
      .m_axi_wdata      (wdata),
      .m_axi_wstrb      (wstrb),
      .m_axi_wlast      (wlast),
      .m_axi_wuser      (wuser),
      .m_axi_bvalid     (bvalid),
      .m_axi_bready     (bready),
      .m_axi_bid        (bid),
      .m_axi_bresp      (bresp),
      .m_axi_arvalid    (arvalid),
      .m_axi_arready    (1'b1),
      .m_axi_arid       (arid),
      .m_axi_araddr     (araddr),
      .m_axi_arlen      (arlen),
      .m_axi_arsize     (arsize),
      .m_axi_arburst    (arburst),
      .m_axi_rvalid     (rvalid),
      .m_axi_rready     (rready),
      .m_axi_rid        (rid),
      .m_axi_rdata      (rdata),
      .m_axi_rresp      (rresp),
      .m_axi_rlast      (rlast)
  );

  // Victim data comes back two cycles after the row read
  always_ff @(posedge clk) begin
    if (!rst_n) vd_pipe <= '0;
    else vd_pipe <= {vd_pipe[1:0], vd_rd_valid};
  end

  // ==========================================================================
  // Bookkeeping
  // ==========================================================================

  int errors;
  int ar_count;
  int aw_count;
  int done_count;
  int retry_count;
  int issue_count;
  int done_trk;
  int free_pulses;
  logic [1:0] poison_seen;
  logic [REP_W-1:0] last_report;
  int reports;
  int lb_writes;
  logic [REP_W-1:0] rd_reports[$];
  logic [255:0] row_seen[int];

  function automatic void check(input bit ok, input string text);
    if (!ok) begin
      errors++;
      $display("ERROR %s", text);
    end
  endfunction

  always @(posedge clk) begin
    if (arvalid) ar_count <= ar_count + 1;
    if (awvalid) aw_count <= aw_count + 1;
    if (rd_done_valid) begin
      done_count <= done_count + 1;
      done_trk   <= int'(rd_done_trk);
    end
    if (lb_free_hold) free_pulses <= free_pulses + 1;
    if (rd_issue_valid) issue_count <= issue_count + 1;
    if (wr_done_valid && wr_done_retry) retry_count <= retry_count + 1;
    if (lb_wr_valid) begin
      poison_seen[lb_wr_row[0]] <= lb_wr_poison;
      row_seen[int'(lb_wr_row)] = lb_wr_data;
      lb_writes <= lb_writes + 1;
    end
    if (rd_err_report[0]) rd_reports.push_back(rd_err_report);
    if (rd_err_report[0] || wr_err_report[0]) begin
      last_report <= rd_err_report[0] ? rd_err_report : wr_err_report;
      reports     <= reports + 1;
    end
  end

  task automatic clear_counts;
    ar_count    = 0;
    aw_count    = 0;
    done_count  = 0;
    retry_count = 0;
    issue_count = 0;
    reports     = 0;
    free_pulses = 0;
    last_report = '0;
    lb_writes   = 0;
    rd_reports.delete();
    row_seen.delete();
  endtask

  function automatic logic [7:0] syndrome_of(input int attempts, input logic [1:0] resp);
    return {4'(attempts), 2'b00, resp};
  endfunction

  task automatic check_report(input int class_code, input int unit, input int attempts,
                              input logic [1:0] resp, input logic [`CVH_HTID_W-1:0] htid,
                              input logic [LA_W-1:0] la, input string what);
    check(reports == 1, $sformatf("%s: %0d reports", what, reports));
    check(last_report[`CVH_ERR_REP_CLASS] == 4'(class_code),
          $sformatf("%s: class %0d, expected %0d", what, last_report[`CVH_ERR_REP_CLASS], class_code));
    check(last_report[`CVH_ERR_REP_UNIT] == 4'(unit), $sformatf("%s: unit", what));
    check(last_report[`CVH_ERR_REP_COUNT] == 4'd1, $sformatf("%s: count", what));
    check(last_report[`CVH_ERR_REP_SYNDROME] == syndrome_of(attempts, resp),
          $sformatf("%s: syndrome %h, expected %h", what, last_report[`CVH_ERR_REP_SYNDROME],
                    syndrome_of(attempts, resp)));
    check(last_report[`CVH_ERR_REP_HTID] == htid && last_report[`CVH_ERR_REP_HTID_VALID],
          $sformatf("%s: htid %h", what, last_report[`CVH_ERR_REP_HTID]));
    check(last_report[`CVH_ERR_REP_LA] == la,
          $sformatf("%s: line %h, expected %h", what, last_report[`CVH_ERR_REP_LA], la));
  endtask

  // ==========================================================================
  // Memory responses
  // ==========================================================================

  // One read of tracker t; beat responses per attempt are given by the test.
  // Every AR is answered, and the read ends with rd_done or a silence. Every
  // attempt uses the buffer of the first, and the tracker then releases it.
  task automatic read_line(input int t, input logic [LA_W-1:0] la, input logic [1:0] resp0[$],
                           input logic [1:0] resp1[$]);
    int attempt = 0;
    int quiet = 0;
    int first_ar = ar_count;
    logic [6:0] first_id = '0;
    trk_la[t*LA_W+:LA_W] = la;
    trk_rd_req[t] = 1'b1;
    while (quiet < 40 && done_count == 0) begin
      @(negedge clk);
      if (ar_count - first_ar > attempt) begin
        check(attempt < resp0.size(), $sformatf("AR %0d beyond the attempts expected", attempt + 1));
        if (attempt == 0) first_id = arid;
        check(!arid[6] && arid == first_id && araddr == {la, 6'd0},
              $sformatf("AR id %h addr %h, first id %h", arid, araddr, first_id));
        repeat (3) @(negedge clk);
        rvalid = 1'b1;
        rid    = arid;
        rresp  = resp0[attempt < resp0.size() ? attempt : 0];
        rlast  = 1'b0;
        rdata  = {8{32'(attempt)}};
        @(negedge clk);
        rresp = resp1[attempt < resp1.size() ? attempt : 0];
        rlast = 1'b1;
        @(negedge clk);
        rvalid = 1'b0;
        rlast  = 1'b0;
        attempt++;
        quiet = 0;
      end else begin
        quiet++;
      end
    end
    check(issue_count == 1 && !trk_rd_req[t], $sformatf("read of tracker %0d: %0d issues", t, issue_count));
    check(done_count == 1, $sformatf("read of tracker %0d: %0d done", t, done_count));
    check(done_trk == t && trk_buf[t*LB_W+:LB_W] == first_id[LB_W-1:0],
          $sformatf("read of tracker %0d: done for tracker %0d, buffer %0d, AR id %h", t, done_trk,
                    trk_buf[t*LB_W+:LB_W], first_id));
    repeat (4) @(negedge clk);
    release_trk(t);
  endtask

  task automatic release_trk(input int t);
    rel_valid = 1'b1;
    rel_trk   = TRK_W'(t);
    @(negedge clk);
    rel_valid = 1'b0;
  endtask

  // Reads of two trackers in flight together take two buffers, and a buffer
  // is taken again only after its tracker has released it
  task automatic test_pool;
    logic [6:0] ids[$];
    clear_counts();
    trk_la[0*LA_W+:LA_W] = 42'h11;
    trk_la[1*LA_W+:LA_W] = 42'h22;
    trk_rd_req[1:0] = 2'b11;
    repeat (12) begin
      @(negedge clk);
      if (arvalid) ids.push_back(arid);
    end
    check(trk_rd_req[1:0] == 2'b00, "read requests still up after the issues");
    check(ids.size() == 2 && ids[0] != ids[1], $sformatf("two reads took ids %p", ids));
    foreach (ids[i]) begin
      rvalid = 1'b1;
      rid    = ids[i];
      rresp  = OKAY;
      rlast  = 1'b0;
      @(negedge clk);
      rlast = 1'b1;
      @(negedge clk);
      rvalid = 1'b0;
      rlast  = 1'b0;
    end
    repeat (4) @(negedge clk);
    check(done_count == 2, $sformatf("pool reads: %0d done", done_count));
    check(trk_buf[0+:LB_W] != trk_buf[LB_W+:LB_W], "two trackers share a buffer");
    release_trk(0);
    release_trk(1);
  endtask

  // One write of entry v; BRESP per attempt given by the test
  task automatic write_line(input int v, input logic [LA_W-1:0] la, input logic [1:0] resps[$]);
    int attempt = 0;
    int quiet = 0;
    int first_aw = aw_count;
    vic_la[v*LA_W+:LA_W] = la;
    vic_wr_req[v] = 1'b1;
    while (quiet < 40) begin
      @(negedge clk);
      if (aw_count - first_aw > attempt) begin
        check(attempt < resps.size(), $sformatf("AW %0d beyond the attempts expected", attempt + 1));
        check(awid == {1'b1, 6'(v)} && awaddr == {la, 6'd0}, $sformatf("AW id %h addr %h", awid, awaddr));
        repeat (8) @(negedge clk);
        bvalid = 1'b1;
        bid    = {1'b1, 6'(v)};
        bresp  = resps[attempt < resps.size() ? attempt : 0];
        @(negedge clk);
        bvalid = 1'b0;
        attempt++;
        quiet = 0;
      end else begin
        quiet++;
      end
    end
    check(!vic_wr_req[v], $sformatf("write of entry %0d still requesting", v));
    vic_wr_req[v] = 1'b0;
  endtask

  // A tracker drops its read request when it hears of the issue
  always @(posedge clk) begin
    if (rd_issue_valid) trk_rd_req[rd_issue_trk] <= 1'b0;
  end

  // The victim keeps its request up until a completion without retry
  always @(posedge clk) begin
    if (wr_done_valid && !wr_done_retry) vic_wr_req[wr_done_vic] <= 1'b0;
  end

  // ==========================================================================
  // Tests
  // ==========================================================================

  task automatic test_reads;
    logic [LA_W-1:0] la = 42'h123_4567_89AB;

    // SLVERR once, cleared by the retry
    mem_retry = 4'd1;
    clear_counts();
    read_line(1, la, '{SLVERR, OKAY}, '{OKAY, OKAY});
    check(ar_count == 2 && issue_count == 1 && done_count == 1,
          $sformatf("recovered read: %0d ARs, %0d issues, %0d done", ar_count, issue_count, done_count));
    check(poison_seen == 2'b00, "recovered read delivered poisoned");
    check_report(C_MEM_RECOVERED, U_MEM_READ, 2, OKAY, 8'h80, la, "recovered read");

    // SLVERR on every attempt
    clear_counts();
    read_line(2, la + 1, '{OKAY, OKAY}, '{SLVERR, SLVERR});
    check(ar_count == 2 && done_count == 1, $sformatf("failed read: %0d ARs", ar_count));
    check(poison_seen == 2'b10, $sformatf("failed read poison %b, expected beat 1 only", poison_seen));
    check_report(C_MEM_RD_FAIL, U_MEM_READ, 2, SLVERR, 8'h80, la + 1, "failed read");

    // DECERR is not retried
    clear_counts();
    read_line(3, la + 2, '{DECERR}, '{OKAY});
    check(ar_count == 1 && done_count == 1, $sformatf("DECERR read: %0d ARs", ar_count));
    check(poison_seen == 2'b01, "DECERR read poison");
    check_report(C_MEM_RD_FAIL, U_MEM_READ, 1, DECERR, 8'h80, la + 2, "DECERR read");

    // Three retries, the third clears it
    mem_retry = 4'd3;
    clear_counts();
    read_line(0, la + 3, '{SLVERR, OKAY, SLVERR, OKAY}, '{OKAY, SLVERR, OKAY, OKAY});
    check(ar_count == 4 && done_count == 1, $sformatf("three retries: %0d ARs", ar_count));
    check_report(C_MEM_RECOVERED, U_MEM_READ, 4, OKAY, 8'h80, la + 3, "three retries");

    // No retry at all
    mem_retry = 4'd0;
    clear_counts();
    read_line(0, la + 4, '{SLVERR}, '{OKAY});
    check(ar_count == 1 && done_count == 1, $sformatf("no retries: %0d ARs", ar_count));
    check_report(C_MEM_RD_FAIL, U_MEM_READ, 1, SLVERR, 8'h80, la + 4, "no retries");

    // A clean read reports nothing
    clear_counts();
    read_line(1, la + 5, '{OKAY}, '{OKAY});
    check(reports == 0 && poison_seen == 2'b00, "clean read");
  endtask

  // A tracker hands its read off before the data arrives. The buffer keeps
  // the line and the way, asks to send once both beats are in, takes the
  // CompAck only after its CompData and frees with one freed-way pulse. Its completion never reaches
  // the tracker, which may already serve another request.
  task automatic test_handoff;
    logic [LA_W-1:0] la = 42'h0CC_0000_1234;
    logic [6:0] id;
    int b;
    clear_counts();
    trk_la[2*LA_W+:LA_W] = la;
    trk_rd_req[2] = 1'b1;
    while (!arvalid) @(negedge clk);
    id = arid;
    b  = int'(id[LB_W-1:0]);
    while (issue_count == 0) @(negedge clk);
    det_valid    = 1'b1;
    det_trk      = 6'd2;
    det_need_ack = 1'b1;
    det_hold     = 1'b1;
    det_set      = 8'd17;
    det_way      = 4'd5;
    @(negedge clk);
    det_valid = 1'b0;
    release_trk(2);
    alloc_la = la;
    bw_set   = 8'd17;
    #1;
    check(lb_held[b] && lb_line_hit && lb_line_idx == LB_W'(b), "detached buffer holds its line");
    check(lb_bw_ways == 12'h020 && lb_set_held, $sformatf("detached buffer ways %h", lb_bw_ways));
    check(!lb_data_req[b] && !lb_acking[b], "data request or CompAck taken before the beats");
    check(lb_wait_flags[b*6+2], "waits for the memory read");
    rvalid = 1'b1;
    rid    = id;
    rresp  = OKAY;
    rlast  = 1'b0;
    @(negedge clk);
    rlast = 1'b1;
    @(negedge clk);
    rvalid = 1'b0;
    rlast  = 1'b0;
    repeat (4) @(negedge clk);
    check(done_count == 0, "completion of a detached buffer reached the tracker");
    check(lb_data_req[b] && lb_src[b*5+:5] == 5'd9 && lb_txn[b*8+:8] == 8'h5a,
          "detached buffer asks to send its CompData");
    data_sent_valid = 1'b1;
    data_sent_buf   = LB_W'(b);
    @(negedge clk);
    data_sent_valid = 1'b0;
    repeat (2) @(negedge clk);
    check(!lb_data_req[b] && lb_held[b] && lb_acking[b] && lb_wait_flags[b*6+5],
          "sent buffer waits for CompAck");
    lb_ack_valid = 2'b10;
    lb_ack_buf   = {LB_W'(b), LB_W'(0)};
    @(negedge clk);
    lb_ack_valid = 2'b00;
    repeat (3) @(negedge clk);
    #1;
    check(!lb_held[b] && !lb_line_hit && lb_bw_ways == 12'h000 && !lb_set_held,
          "buffer still holds after its CompAck");
    check(free_pulses == 1 && lb_free_set == 8'd17, $sformatf("%0d freed-way pulses", free_pulses));
  endtask

  task automatic test_writes;
    logic [LA_W-1:0] base = 42'h0AB_CDEF_0000;

    // A write that fails after its retry enters the table
    mem_retry = 4'd1;
    clear_counts();
    write_line(2, base, '{SLVERR, SLVERR});
    check(aw_count == 2 && retry_count == 1, $sformatf("failed write: %0d AWs, %0d retries", aw_count, retry_count));
    check(status_flt_used == 4'd1 && !status_poison_all, "table after one failed write");
    check_report(C_MEM_WR_FAIL, U_MEM_WRITE, 2, SLVERR, 8'h42, base, "failed write");

    // A read of the line is poisoned on both beats although memory answers OKAY
    clear_counts();
    read_line(1, base, '{OKAY}, '{OKAY});
    check(poison_seen == 2'b11, $sformatf("read of a failed line poison %b", poison_seen));
    check(reports == 0, "read of a failed line reported");

    // A retry that succeeds is recovered and removes nothing else
    clear_counts();
    write_line(1, base + 1, '{DECERR, OKAY});
    check(aw_count == 2, "recovered write AWs");
    check_report(C_MEM_RECOVERED, U_MEM_WRITE, 2, OKAY, 8'h41, base + 1, "recovered write");
    check(status_flt_used == 4'd1, "table after a recovered write");

    // An OKAY write of the failed line removes it
    clear_counts();
    write_line(3, base, '{OKAY});
    check(status_flt_used == 4'd0 && reports == 0, "table after the line is written");
    read_line(2, base, '{OKAY}, '{OKAY});
    check(poison_seen == 2'b00, "read after the line was written again");

    // Nine failed lines: eight fill the table, the ninth sets the poison flag
    mem_retry = 4'd0;
    for (int i = 0; i < 9; i++) begin
      clear_counts();
      write_line(i % VICTIMS, base + 42'(16 + i), '{SLVERR});
      check_report(i < 8 ? C_MEM_WR_FAIL : C_FLT_FULL, U_MEM_WRITE, 1, SLVERR, {2'b01, 6'(i % VICTIMS)},
                   base + 42'(16 + i), $sformatf("failed write %0d", i));
    end
    check(status_flt_used == 4'd8 && status_poison_all, "table full and poison flag set");

    // Every read is poisoned from then on
    clear_counts();
    read_line(3, base + 42'h1000, '{OKAY}, '{OKAY});
    check(poison_seen == 2'b11, "read after the poison flag");
  endtask

  // A line already in the table fails again and must stay poisoned until an
  // OKAY write of it
  task automatic test_flt_refail;
    logic [LA_W-1:0] line = 42'h0CD_0123_4000;

    mem_retry = 4'd1;
    clear_counts();
    write_line(0, line, '{SLVERR, SLVERR});
    check_report(C_MEM_WR_FAIL, U_MEM_WRITE, 2, SLVERR, {1'b1, 6'd0}, line, "first failed write");
    check(status_flt_used == 4'd1, $sformatf("table holds %0d lines after one failed write", status_flt_used));

    // Written again from another entry, failing again
    clear_counts();
    write_line(1, line, '{DECERR, SLVERR});
    check(aw_count == 2 && retry_count == 1,
          $sformatf("repeated failed write: %0d AWs, %0d retries", aw_count, retry_count));
    check_report(C_MEM_WR_FAIL, U_MEM_WRITE, 2, SLVERR, {1'b1, 6'd1}, line, "repeated failed write");
    check(status_flt_used != 4'd0, "table empty after the line failed again");
    check(!status_poison_all, "poison flag set with the table not full");

    clear_counts();
    read_line(2, line, '{OKAY}, '{OKAY});
    check(poison_seen == 2'b11, $sformatf("read after a repeated failed write poison %b, expected 11", poison_seen));
    check(reports == 0, "read of a failed line reported");

    // One OKAY write removes the line, however often it failed
    clear_counts();
    write_line(3, line, '{OKAY});
    check(reports == 0, "OKAY write reported");
    check(status_flt_used == 4'd0, $sformatf("table holds %0d lines after the OKAY write", status_flt_used));
    clear_counts();
    read_line(0, line, '{OKAY}, '{OKAY});
    check(poison_seen == 2'b00, $sformatf("read after the OKAY write poison %b", poison_seen));
  endtask

  // Three reads against a pool of MEM_READS = 2. Every first attempt fails
  // with SLVERR on both beats and every retry returns OKAY, so each read must
  // end with the retry's data, unpoisoned, and one MEM_RECOVERED report.
  task automatic test_retry_full;
    localparam READS = 3;
    logic [LA_W-1:0] la[READS];
    logic [6:0] pend_id[$];
    logic [47:0] pend_addr[$];
    int pend_at[$];
    int tries[int];
    int done_of[READS];
    logic [255:0] row_data[int];
    logic row_poison[int];
    logic [6:0] cur_id;
    logic [47:0] cur_addr;
    int cur_try;
    int beat = -1;
    int cycle = 0;
    int ars = 0;
    int b;

    check(MEM_READS == 2, $sformatf("bench built with MEM_READS %0d, test needs 2", MEM_READS));
    mem_retry = 4'd1;
    clear_counts();
    for (int t = 0; t < READS; t++) begin
      la[t] = 42'h0EE_0000_0100 + 42'(t);
      done_of[t] = 0;
      trk_la[t*LA_W+:LA_W] = la[t];
    end
    trk_rd_req[READS-1:0] = '1;

    while (cycle < 800 && done_count < READS) begin
      @(negedge clk);
      cycle++;

      // Address and write capture
      if (arvalid) begin
        pend_id.push_back(arid);
        pend_addr.push_back(araddr);
        pend_at.push_back(cycle);
        ars++;
      end
      if (lb_wr_valid) begin
        row_data[int'(lb_wr_row)]   = lb_wr_data;
        row_poison[int'(lb_wr_row)] = lb_wr_poison;
      end
      if (rd_done_valid && int'(rd_done_trk) < READS) done_of[rd_done_trk]++;

      // Two beats per AR, in order, three cycles after the address
      rvalid = 1'b0;
      rlast  = 1'b0;
      if (beat == 1) begin
        rvalid = 1'b1;
        rid    = cur_id;
        rlast  = 1'b1;
        rresp  = cur_try == 0 ? SLVERR : OKAY;
        rdata  = {4{32'(cur_addr), 16'(cur_try), 16'd1}};
        beat   = -1;
      end else if (pend_id.size() != 0 && cycle - pend_at[0] >= 3) begin
        cur_id  = pend_id.pop_front();
        cur_addr = pend_addr.pop_front();
        void'(pend_at.pop_front());
        cur_try = tries.exists(int'(cur_id)) ? tries[int'(cur_id)] : 0;
        tries[int'(cur_id)] = cur_try + 1;
        rvalid  = 1'b1;
        rid     = cur_id;
        rresp   = cur_try == 0 ? SLVERR : OKAY;
        rdata   = {4{32'(cur_addr), 16'(cur_try), 16'd0}};
        beat    = 1;
      end
    end
    rvalid = 1'b0;
    rlast  = 1'b0;
    repeat (8) @(negedge clk);

    check(done_count == READS, $sformatf("pool full: %0d of %0d reads done after %0d cycles, %0d ARs",
                                         done_count, READS, cycle, ars));
    check(ars == 2 * READS, $sformatf("pool full: %0d ARs, expected %0d", ars, 2 * READS));
    check(issue_count == READS, $sformatf("pool full: %0d issues", issue_count));
    check(reports == READS, $sformatf("pool full: %0d reports, expected %0d", reports, READS));
    for (int t = 0; t < READS; t++) begin
      check(done_of[t] == 1, $sformatf("pool full: read of tracker %0d done %0d times", t, done_of[t]));
      b = int'(trk_buf[t*LB_W+:LB_W]);
      for (int k = 0; k < 2; k++) begin
        check(row_data.exists(2 * b + k) && row_data[2 * b + k] == {4{32'(la[t] << 6), 16'd1, 16'(k)}},
              $sformatf("pool full: tracker %0d beat %0d data not from its retry", t, k));
        check(row_poison.exists(2 * b + k) && !row_poison[2 * b + k],
              $sformatf("pool full: tracker %0d beat %0d poisoned", t, k));
      end
    end
    if (done_count == READS) begin
      for (int t = 0; t < READS; t++) release_trk(t);
    end
  endtask

  // R beats of one burst on consecutive cycles, the last with RLAST
  task automatic send_beats(input logic [6:0] id, input logic [1:0] resps[$], input logic [31:0] tag);
    foreach (resps[i]) begin
      rvalid = 1'b1;
      rid    = id;
      rresp  = resps[i];
      rlast  = (i == resps.size() - 1);
      rdata  = {8{tag + 32'(i)}};
      @(negedge clk);
    end
    rvalid = 1'b0;
    rlast  = 1'b0;
  endtask

  // Report i of the read unit is the PROTO record of a stray beat with RID id
  task automatic check_stray_report(input int i, input logic [6:0] id, input string what);
    logic [REP_W-1:0] rep;
    bit named;
    if (i >= rd_reports.size()) begin
      check(1'b0, $sformatf("%s: report %0d missing", what, i));
      return;
    end
    rep   = rd_reports[i];
    named = !id[6] && int'(id[5:0]) < LINE_BUFS;
    check(rep[`CVH_ERR_REP_CLASS] == 4'(C_PROTO) && rep[`CVH_ERR_REP_UNIT] == 4'(U_MEM_READ)
          && rep[`CVH_ERR_REP_COUNT] == 4'd1,
          $sformatf("%s: class %0d unit %0d count %0d", what, rep[`CVH_ERR_REP_CLASS],
                    rep[`CVH_ERR_REP_UNIT], rep[`CVH_ERR_REP_COUNT]));
    check(rep[`CVH_ERR_REP_SYNDROME] == 8'(PROTO_STRAY_R),
          $sformatf("%s: syndrome %h", what, rep[`CVH_ERR_REP_SYNDROME]));
    check(rep[`CVH_ERR_REP_HTID_VALID] == named && (!named || rep[`CVH_ERR_REP_HTID] == {2'b10, id[5:0]}),
          $sformatf("%s: htid %h valid %b for RID %h", what, rep[`CVH_ERR_REP_HTID],
                    rep[`CVH_ERR_REP_HTID_VALID], id));
    check(rep[`CVH_ERR_REP_LA] == '0, $sformatf("%s: line %h", what, rep[`CVH_ERR_REP_LA]));
  endtask

  // R beats whose RID names no read in flight are dropped: no buffer write,
  // no retry or AR, one PROTO record per beat. The bench runs with
  // +allow_stray_r_beats so that the AXI checker lets them through.
  task automatic test_stray;
    logic [LA_W-1:0] la = 42'h0DD_0000_0040;
    logic [6:0] strays[$];
    logic [6:0] ids[$];
    logic [6:0] id;
    int b;

    mem_retry = 4'd1;
    clear_counts();
    read_line(0, la, '{OKAY}, '{OKAY});
    check(reports == 0, "clean read before the stray beats reported");

    // Free buffers, with and without SLVERR, then RIDs past the last buffer
    // and one from the write ID space, some back to back
    clear_counts();
    send_beats(7'h00, '{OKAY}, 32'h5700_0000);
    strays.push_back(7'h00);
    send_beats(7'h01, '{SLVERR, SLVERR}, 32'h5701_0000);
    strays.push_back(7'h01);
    strays.push_back(7'h01);
    repeat (2) @(negedge clk);
    send_beats(7'h00, '{SLVERR}, 32'h5702_0000);
    strays.push_back(7'h00);
    send_beats(7'(LINE_BUFS), '{SLVERR}, 32'h5703_0000);
    strays.push_back(7'(LINE_BUFS));
    send_beats(7'h3F, '{OKAY, SLVERR}, 32'h5704_0000);
    strays.push_back(7'h3F);
    strays.push_back(7'h3F);
    send_beats(7'h41, '{SLVERR}, 32'h5705_0000);
    strays.push_back(7'h41);
    repeat (40) @(negedge clk);
    check(ar_count == 0, $sformatf("stray beats: %0d ARs", ar_count));
    check(lb_writes == 0, $sformatf("stray beats: %0d line buffer writes", lb_writes));
    check(done_count == 0 && issue_count == 0, "stray beats: a read completed or issued");
    check(rd_reports.size() == strays.size(),
          $sformatf("stray beats: %0d reports, expected %0d", rd_reports.size(), strays.size()));
    foreach (strays[i]) check_stray_report(i, strays[i], $sformatf("stray beat %0d", i));

    // Strays around a read that is retried: one to a free buffer, one between
    // its beats and one to its own buffer between the attempts
    clear_counts();
    trk_la[1*LA_W+:LA_W] = la + 1;
    trk_rd_req[1] = 1'b1;
    for (int wait_cycles = 0; wait_cycles < 40 && !arvalid; wait_cycles++) @(negedge clk);
    check(arvalid, "read among strays: no AR");
    id = arid;
    b  = int'(id[LB_W-1:0]);
    repeat (2) @(negedge clk);
    send_beats(7'(LB_W'(b + 1)), '{SLVERR}, 32'h5710_0000);
    rvalid = 1'b1;
    rid    = id;
    rresp  = OKAY;
    rlast  = 1'b0;
    rdata  = {8{32'h5711_0000}};
    @(negedge clk);
    send_beats(7'h06, '{OKAY}, 32'h5712_0000);
    rvalid = 1'b1;
    rid    = id;
    rresp  = SLVERR;
    rlast  = 1'b1;
    rdata  = {8{32'h5713_0000}};
    @(negedge clk);
    send_beats(id, '{SLVERR}, 32'h5714_0000);
    for (int wait_cycles = 0; wait_cycles < 40 && ar_count < 2; wait_cycles++) @(negedge clk);
    check(ar_count == 2 && arid == id && araddr == {la + 1, 6'd0},
          $sformatf("retry after the strays: %0d ARs, id %h", ar_count, arid));
    repeat (3) @(negedge clk);
    send_beats(id, '{OKAY, OKAY}, 32'h5720_0000);
    repeat (8) @(negedge clk);
    check(ar_count == 2 && done_count == 1 && done_trk == 1,
          $sformatf("read among strays: %0d ARs, %0d done", ar_count, done_count));
    check(lb_writes == 4 && poison_seen == 2'b00,
          $sformatf("read among strays: %0d writes, poison %b", lb_writes, poison_seen));
    check(row_seen.exists(2 * b) && row_seen[2 * b] == {8{32'h5720_0000}}
          && row_seen.exists(2 * b + 1) && row_seen[2 * b + 1] == {8{32'h5720_0001}},
          "read among strays: rows do not hold the retry data");
    check(rd_reports.size() == 4, $sformatf("read among strays: %0d reports, expected 4", rd_reports.size()));
    check_stray_report(0, 7'(LB_W'(b + 1)), "stray to a free buffer");
    check_stray_report(1, 7'h06, "stray between the beats");
    check_stray_report(2, id, "stray between the attempts");
    if (rd_reports.size() > 3) begin
      check(rd_reports[3][`CVH_ERR_REP_CLASS] == 4'(C_MEM_RECOVERED)
            && rd_reports[3][`CVH_ERR_REP_HTID] == {2'b10, 6'(b)},
            "read among strays: MEM_RECOVERED record");
    end
    release_trk(1);

    // Every buffer takes one read afterwards, with one AR each
    clear_counts();
    for (int t = 0; t < TRACKERS; t++) trk_la[t*LA_W+:LA_W] = la + 42'(16 + t);
    trk_rd_req = '1;
    repeat (16) begin
      @(negedge clk);
      if (arvalid) ids.push_back(arid);
    end
    check(ids.size() == TRACKERS, $sformatf("reads after the strays: %0d ARs", ids.size()));
    foreach (ids[i]) send_beats(ids[i], '{OKAY, OKAY}, 32'h5730_0000 + 32'(i << 4));
    repeat (8) @(negedge clk);
    check(ar_count == TRACKERS && done_count == TRACKERS && rd_reports.size() == 0,
          $sformatf("reads after the strays: %0d ARs, %0d done, %0d reports", ar_count, done_count,
                    rd_reports.size()));
    check(lb_writes == 2 * TRACKERS && poison_seen == 2'b00,
          $sformatf("reads after the strays: %0d writes", lb_writes));
    for (int t = 0; t < TRACKERS; t++) release_trk(t);
  endtask

  initial begin
    string only;
    rst_n      = 1'b0;
    mem_retry  = 4'd1;
    trk_rd_req = '0;
    trk_la     = '0;
    rel_valid  = 1'b0;
    rel_trk    = '0;
    det_valid  = 1'b0;
    det_trk    = '0;
    det_need_ack = 1'b0;
    det_hold   = 1'b0;
    det_set    = '0;
    det_way    = '0;
    data_sent_valid = 1'b0;
    data_sent_buf = '0;
    lb_ack_valid = '0;
    lb_ack_buf = '0;
    alloc_la   = '0;
    bw_set     = '0;
    vic_wr_req = '0;
    vic_la     = '0;
    bvalid     = 1'b0;
    bid        = '0;
    bresp      = '0;
    rvalid     = 1'b0;
    rid        = '0;
    rdata      = '0;
    rresp      = '0;
    rlast      = 1'b0;
    errors     = 0;
    clear_counts();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (4) @(negedge clk);
    if (!$value$plusargs("test=%s", only)) only = "mem_errors";
    case (only)
      "mem_errors": begin
        test_reads();
        test_pool();
        test_handoff();
        test_writes();
      end
      "mem_flt_refail": test_flt_refail();
      "mem_retry_full": test_retry_full();
      "mem_stray_beat": test_stray();
      default: check(1'b0, {"unknown test ", only});
    endcase
    if (errors == 0) $display("PASS %s seed=1", only);
    else $display("FAIL %s seed=1 (%0d errors)", only, errors);
    $finish;
  end

endmodule
