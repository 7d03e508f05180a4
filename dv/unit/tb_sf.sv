// ============================================================================
// tb_sf.sv
// Unit testbench of the snoop-filter pipeline
// ============================================================================
`include "cvh_defs.vh"
`include "cvh_regs.vh"

module tb_sf;

  parameter SF_SETS = 256;

  localparam SET_W = $clog2(SF_SETS);
  localparam TAG_W = `CVH_LA_W - `CVH_SLICE_W - SET_W;
  localparam WAYS = 12;
  localparam TRACKERS = 64;
  localparam ENTRY_W = `CVH_CORE_W + `CVH_CORES + `CVH_STATE_W + TAG_W;
  localparam CHECK_W = check_width(ENTRY_W);
  localparam CODE_W = ENTRY_W + CHECK_W;
  localparam ROW_W = WAYS * CODE_W;
  localparam RESULT_DELAY = 5;
  localparam REP_W = `CVH_ERR_REP_W;

  function automatic integer check_width(input integer data_w);
    integer r;
    r = 1;
    while ((1 << r) < data_w + r + 1) r = r + 1;
    return r + 1;
  endfunction

  // ==========================================================================
  // Design under test
  // ==========================================================================
  logic                     clk = 1'b0;
  logic                     rst_n;
  wire                      init_done;
  logic                     new_valid;
  wire                      new_ready;
  logic [   `CVH_TRK_W-1:0] new_trk;
  logic [`CVH_REQ_OP_W-1:0] new_opcode;
  logic [    `CVH_LA_W-1:0] new_la;
  logic [  `CVH_CORE_W-1:0] new_src;
  logic                     rep_valid;
  wire                      rep_ready;
  logic [   `CVH_TRK_W-1:0] rep_trk;
  logic [`CVH_REQ_OP_W-1:0] rep_opcode;
  logic [    `CVH_LA_W-1:0] rep_la;
  logic [  `CVH_CORE_W-1:0] rep_src;
  wire  [        SET_W-1:0] bw_set;
  logic [         WAYS-1:0] bw_ways;
  wire                      res_valid;
  wire  [   `CVH_TRK_W-1:0] res_trk;
  wire                      res_wait_way;
  wire                      res_wait_free;
  wire                      res_wait_park;
  wire                      res_hold_way;
  wire  [        SET_W-1:0] res_set;
  wire  [              3:0] res_way;
  wire                      res_snp_valid;
  wire  [`CVH_SNP_OP_W-1:0] res_snp_op;
  wire  [   `CVH_CORES-1:0] res_snp_targets;
  wire                      res_fwd_valid;
  wire  [  `CVH_CORE_W-1:0] res_fwd_core;
  wire  [              1:0] res_grant;
  wire                      res_rd_now;
  wire                      res_rd_nofwd;
  wire  [              1:0] res_reply;
  wire  [              1:0] res_gstate;
  wire                      res_dirty;
  wire                      res_need_ack;
  wire                      fg_valid;
  wire  [   `CVH_TRK_W-1:0] fg_trk;
  logic                     fg_ready;
  logic                     scrub_en;
  logic [             15:0] scrub_rate;
  logic                     inj_arm;
  logic                     inj_double;
  logic                     inj_repeat;
  logic [             15:0] inj_interval;
  logic [              6:0] inj_bit;
  logic [              3:0] inj_word;
  wire                      inj_done;
  wire  [      4*REP_W-1:0] err_reports;
  wire                      recover_valid;
  wire  [        SET_W-1:0] recover_set;
  wire                      rcv_drop;
  logic [              1:0] rcv_park_valid;
  logic [      2*SET_W-1:0] rcv_park_set;
  logic                     rcv_row_req;
  logic [        SET_W-1:0] rcv_row_set;
  wire                      rcv_row_done;
  wire                      sf_init_active;
  wire  [        SET_W-3:0] sf_init_row;
  wire                      sf_rd_valid;
  wire  [        SET_W-1:0] sf_rd_set;
  wire  [        ROW_W-1:0] sf_rd_data;
  wire                      sf_wr_valid;
  wire  [        SET_W-1:0] sf_wr_set;
  wire  [        ROW_W-1:0] sf_wr_data;
  wire  [              7:0] sf_queue_count;
  logic                     garble_on = 1'b0;
  logic [        ROW_W-1:0] garble_data = '0;
  wire  [        ROW_W-1:0] store_wr_data = (garble_on && !sf_wr_valid) ? garble_data : sf_wr_data;

  always #5 clk = ~clk;

  cvh_sf #(
      .SF_SETS (SF_SETS),
      .TRACKERS(TRACKERS)
  ) dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .slice_id        (3'd0),
      .init_done       (init_done),
      .new_valid       (new_valid),
      .new_ready       (new_ready),
      .new_trk         (new_trk),
      .new_opcode      (new_opcode),
      .new_la          (new_la),
      .new_src         (new_src),
      .rep_valid       (rep_valid),
      .rep_ready       (rep_ready),
      .rep_trk         (rep_trk),
      .rep_opcode      (rep_opcode),
      .rep_la          (rep_la),
      .rep_src         (rep_src),
      .bw_set          (bw_set),
      .bw_trk          (),
      .bw_ways         (bw_ways),
      .bw_full         (1'b0),
      .rc_query_line   (),
      .rc_query_hit    (1'b0),
      .rc_query_vic    ('0),
      .rc_entry_ok     (1'b0),
      .recall_take     (),
      .res_valid       (res_valid),
      .res_trk         (res_trk),
      .res_wait_way    (res_wait_way),
      .res_wait_free   (res_wait_free),
      .res_wait_park   (res_wait_park),
      .res_wait_recall (),
      .res_wait_vic    (),
      .res_hold_way    (res_hold_way),
      .res_set         (res_set),
      .res_way         (res_way),
      .res_snp_valid   (res_snp_valid),
      .res_snp_op      (res_snp_op),
      .res_snp_targets (res_snp_targets),
      .res_fwd_valid   (res_fwd_valid),
      .res_fwd_core    (res_fwd_core),
      .res_grant       (res_grant),
      .res_rd_now      (res_rd_now),
      .res_rd_nofwd    (res_rd_nofwd),
      .res_reply       (res_reply),
      .res_gstate      (res_gstate),
      .res_dirty       (res_dirty),
      .res_need_ack    (res_need_ack),
      .res_recall_valid(),
      .res_recall_la   (),
      .res_recall_state(),
      .res_recall_presence(),
      .fg_valid        (fg_valid),
      .fg_trk          (fg_trk),
      .fg_ready        (fg_ready),
      .scrub_en        (scrub_en),
      .scrub_rate      (scrub_rate),
      .inj_arm         (inj_arm),
      .inj_double      (inj_double),
      .inj_repeat      (inj_repeat),
      .inj_random      (1'b0),
      .inj_interval    (inj_interval),
      .inj_bit         (inj_bit),
      .inj_word        (inj_word),
      .inj_done        (inj_done),
      .err_reports     (err_reports),
      .recover_valid   (recover_valid),
      .recover_set     (recover_set),
      .rcv_drop        (rcv_drop),
      .rcv_park_valid  (rcv_park_valid),
      .rcv_park_set    (rcv_park_set),
      .rcv_row_req     (rcv_row_req),
      .rcv_row_set     (rcv_row_set),
      .rcv_row_done    (rcv_row_done),
      .init_active     (sf_init_active),
      .init_row        (sf_init_row),
      .row_rd_valid    (sf_rd_valid),
      .row_rd_set      (sf_rd_set),
      .row_rd_data     (sf_rd_data),
      .row_wr_valid    (sf_wr_valid),
      .row_wr_set      (sf_wr_set),
      .row_wr_data     (sf_wr_data),
      .queue_count     (sf_queue_count)
  );

  cvh_sf_store #(
      .SF_SETS(SF_SETS)
  ) dut_store (
      .clk        (clk),
      .rst_n      (rst_n),
      .init_active(sf_init_active),
      .init_row   (sf_init_row),
      .rd_valid   (sf_rd_valid),
      .rd_set     (sf_rd_set),
      .rd_data    (sf_rd_data),
      .wr_valid   (sf_wr_valid),
      .wr_set     (sf_wr_set),
      .wr_data    (store_wr_data),
      .queue_count(sf_queue_count)
  );

  // ==========================================================================
  // Twin store
  // ==========================================================================
  // The twin sees the same traffic with its push data zero while no row is
  // pushed. A free slot loads the push data in every cycle, so any difference
  // between the two stores is data of a free slot that a reader has used.
  wire  [ROW_W-1:0] twin_wr_data = sf_wr_valid ? sf_wr_data : '0;
  wire  [ROW_W-1:0] twin_rd_data;
  wire  [      7:0] twin_queue_count;

  cvh_sf_store #(
      .SF_SETS(SF_SETS)
  ) twin_store (
      .clk        (clk),
      .rst_n      (rst_n),
      .init_active(sf_init_active),
      .init_row   (sf_init_row),
      .rd_valid   (sf_rd_valid),
      .rd_set     (sf_rd_set),
      .rd_data    (twin_rd_data),
      .wr_valid   (sf_wr_valid),
      .wr_set     (sf_wr_set),
      .wr_data    (twin_wr_data),
      .queue_count(twin_queue_count)
  );

  always @(posedge clk) begin
    logic [31:0] word;
    if (garble_on) begin
      for (int b = 0; b < ROW_W; b++) begin
        if (b % 32 == 0) word = $urandom;
        garble_data[b] <= word[b%32];
      end
    end
  end

  // Compared in the middle of the cycle, RAM rows only after initialization
  longint twin_compares = 0;
  longint twin_bypass_reads = 0;
  longint idle_loads = 0;
  longint twin_mismatches = 0;
  always @(negedge clk) begin
    if (rst_n) begin
      twin_compares++;
      if (sf_queue_count != twin_queue_count) begin
        twin_mismatches++;
        fail($sformatf("queue counts %h, twin %h", sf_queue_count, twin_queue_count));
      end
      if (dut_store.wq_drain != twin_store.wq_drain
          || dut_store.wq_drain_row != twin_store.wq_drain_row
          || dut_store.wq_drain_data != twin_store.wq_drain_data) begin
        twin_mismatches++;
        fail($sformatf("bank writes differ from the twin, drains %b and %b",
                       dut_store.wq_drain, twin_store.wq_drain));
      end
      if (init_done && dut.p2_valid_reg && sf_rd_data != twin_rd_data) begin
        twin_mismatches++;
        fail($sformatf("P2 row of set %0d differs from the twin, bypass %0d slot %0d",
                       dut.p2_set_reg, dut_store.p2_byp_reg, dut_store.p2_byp_slot_reg));
      end
      if (dut.p2_valid_reg && dut_store.p2_byp_reg) twin_bypass_reads++;
      if (garble_on && !sf_wr_valid && dut_store.u_wqueue.load != '0) idle_loads++;
    end
  end

  // ==========================================================================
  // Upset requests, read by the module bound into each RAM
  // ==========================================================================
  logic upset_valid = 1'b0;
  int upset_row = 0;
  int upset_bit = 0;

  // ==========================================================================
  // Bookkeeping
  // ==========================================================================
  string test_name;
  int seed;
  longint cycle = 0;
  int errors = 0;
  int checks = 0;
  bit stop_on_error = 1'b0;

  function automatic void fail(input string text);
    errors++;
    if (errors <= 12) $display("ERROR cycle %0d: %s", cycle, text);
  endfunction

  function automatic void check(input bit ok, input string text);
    checks++;
    if (!ok) begin
      errors++;
      if (errors <= 12) $display("ERROR cycle %0d: %s", cycle, text);
    end
  endfunction

  // ==========================================================================
  // Reference filter: one entry per set and way
  // ==========================================================================
  logic [1:0] model_state[SF_SETS][WAYS];
  logic [TAG_W-1:0] model_tag[SF_SETS][WAYS];
  logic [31:0] model_pres[SF_SETS][WAYS];
  logic [4:0] model_fwd[SF_SETS][WAYS];
  bit dead_set[SF_SETS];
  logic [CODE_W-1:0] flip_mask[SF_SETS][WAYS];
  bit counted[SF_SETS][WAYS];

  function automatic void model_clear();
    for (int s = 0; s < SF_SETS; s++) begin
      dead_set[s] = 1'b0;
      for (int w = 0; w < WAYS; w++) begin
        model_state[s][w] = `CVH_SF_I;
        model_tag[s][w]   = '0;
        model_pres[s][w]  = '0;
        model_fwd[s][w]   = '0;
        flip_mask[s][w]   = '0;
        counted[s][w]     = 1'b0;
      end
    end
  endfunction

  // ==========================================================================
  // Stored codeword errors
  // ==========================================================================
  // Bits of each stored codeword that differ from the coded model entry. The
  // entry code is the extended Hamming code of the architecture document:
  // data bit k at the k-th position from 3 on that is not a power of two,
  // Hamming check bit c at position 2^c, the parity bit at position 0, and a
  // syndrome of {parity error, XOR of the flipped positions}.
  int code_pos[CODE_W];

  typedef struct {
    int corr_count;
    int corr_way;
    logic [7:0] corr_syn;
    int uncorr_count;
    int uncorr_way;
    logic [7:0] uncorr_syn;
  } errsum_t;

  function automatic void code_positions();
    int pos;
    pos = 2;
    for (int k = 0; k < ENTRY_W; k++) begin
      do pos++; while ((pos & (pos - 1)) == 0);
      code_pos[k] = pos;
    end
    for (int c = 0; c < CHECK_W - 1; c++) code_pos[ENTRY_W+c] = 1 << c;
    code_pos[CODE_W-1] = 0;
  endfunction

  function automatic logic [7:0] syndrome_of(input logic [CODE_W-1:0] mask);
    logic [6:0] ham;
    ham = '0;
    for (int b = 0; b < CODE_W; b++) if (mask[b]) ham ^= 7'(code_pos[b]);
    return {^mask, ham};
  endfunction

  function automatic errsum_t err_summary(input int set, input bit new_only = 1'b0);
    errsum_t es;
    es = '{default: 0};
    es.corr_way = -1;
    es.uncorr_way = -1;
    for (int w = 0; w < WAYS; w++) begin
      int n;
      n = (new_only && counted[set][w]) ? 0 : $countones(flip_mask[set][w]);
      if (n == 1) begin
        if (es.corr_count == 0) begin
          es.corr_way = w;
          es.corr_syn = syndrome_of(flip_mask[set][w]);
        end
        es.corr_count++;
      end else if (n == 2) begin
        if (es.uncorr_count == 0) begin
          es.uncorr_way = w;
          es.uncorr_syn = syndrome_of(flip_mask[set][w]);
        end
        es.uncorr_count++;
      end else if (n > 2) begin
        fail($sformatf("set %0d way %0d holds %0d flipped bits", set, w, n));
      end
    end
    return es;
  endfunction

  // A row is written back corrected unless it holds an uncorrectable entry
  function automatic void row_read(input int set, input errsum_t es, input bit writes,
                                   input bit counts = 1'b1);
    if (es.uncorr_count == 0 && (writes || es.corr_count > 0))
      for (int w = 0; w < WAYS; w++) flip_mask[set][w] = '0;
    if (counts) mark_counted(set);
  endfunction

  function automatic void mark_counted(input int set);
    for (int w = 0; w < WAYS; w++) counted[set][w] = flip_mask[set][w] != '0;
  endfunction

  // Stored tag of a way; an entry in state I is all zero
  function automatic logic [TAG_W-1:0] stored_tag(input int set, input int way);
    return (model_state[set][way] == `CVH_SF_I) ? '0 : model_tag[set][way];
  endfunction

  function automatic logic [REP_W-1:0] report_slot(input int n);
    return err_reports[n*REP_W+:REP_W];
  endfunction

  // Slot n: 0 pass SF_CORR, 1 pass SF_UNCORR, 2 scrubber SF_CORR, 3 scrubber SF_UNCORR
  int corr_counted = 0;
  int uncorr_counted = 0;
  int scrub_reports = 0;
  int corr_reported = 0;
  int uncorr_reported = 0;
  int uncorr_by_set[SF_SETS];

  function automatic void check_report(input int n, input errsum_t es, input int set, input int trk,
                                       input string id);
    logic [REP_W-1:0] r;
    logic [41:0] la;
    bit uncorr;
    bit scrub;
    int count;
    int way;
    logic [7:0] syn;
    uncorr = (n % 2) == 1;
    scrub = n >= 2;
    count = uncorr ? es.uncorr_count : es.corr_count;
    way = uncorr ? es.uncorr_way : es.corr_way;
    syn = uncorr ? es.uncorr_syn : es.corr_syn;
    r = report_slot(n);
    if (r[`CVH_ERR_REP_VALID] && uncorr) begin
      uncorr_reported += int'(r[`CVH_ERR_REP_COUNT]);
      uncorr_by_set[int'(r[`CVH_ERR_REP_LA][3+:SET_W])] += int'(r[`CVH_ERR_REP_COUNT]);
    end else if (r[`CVH_ERR_REP_VALID]) corr_reported += int'(r[`CVH_ERR_REP_COUNT]);
    check(r[`CVH_ERR_REP_VALID] == (count > 0), $sformatf(
          "%s: report slot %0d valid %0d, expected %0d entries", id, n, r[`CVH_ERR_REP_VALID], count));
    if (count == 0 || !r[`CVH_ERR_REP_VALID]) return;
    if (uncorr) uncorr_counted += int'(r[`CVH_ERR_REP_COUNT]);
    else corr_counted += int'(r[`CVH_ERR_REP_COUNT]);
    la = r[`CVH_ERR_REP_LA];
    check(r[`CVH_ERR_REP_CLASS] == (uncorr ? `CVH_ERR_CLASS_SF_UNCORR : `CVH_ERR_CLASS_SF_CORR),
          $sformatf("%s: slot %0d class %0d", id, n, r[`CVH_ERR_REP_CLASS]));
    check(int'(r[`CVH_ERR_REP_COUNT]) == count, $sformatf(
          "%s: slot %0d count %0d, expected %0d", id, n, r[`CVH_ERR_REP_COUNT], count));
    check(r[`CVH_ERR_REP_UNIT] == (scrub ? `CVH_ERR_UNIT_SCRUBBER : `CVH_ERR_UNIT_SF_PASS),
          $sformatf("%s: slot %0d unit %0d", id, n, r[`CVH_ERR_REP_UNIT]));
    check(r[`CVH_ERR_REP_SYNDROME] == syn, $sformatf(
          "%s: slot %0d syndrome %02h, expected %02h", id, n, r[`CVH_ERR_REP_SYNDROME], syn));
    check(int'(r[`CVH_ERR_REP_WAY]) == way, $sformatf(
          "%s: slot %0d way %0d, expected %0d", id, n, r[`CVH_ERR_REP_WAY], way));
    check(r[`CVH_ERR_REP_BEAT] == 1'b0, $sformatf("%s: slot %0d beat set", id, n));
    check(r[`CVH_ERR_REP_HTID_VALID] == !scrub, $sformatf(
          "%s: slot %0d htid_valid %0d", id, n, r[`CVH_ERR_REP_HTID_VALID]));
    if (!scrub)
      check(r[`CVH_ERR_REP_HTID] == {`CVH_HTID_TRK, 6'(trk)}, $sformatf(
            "%s: slot %0d htid %0d, expected tracker %0d", id, n, r[`CVH_ERR_REP_HTID], trk));
    check(int'(la[3+:SET_W]) == set, $sformatf(
          "%s: slot %0d address %011h, set %0d", id, n, la, set));
    if (!uncorr)
      check(la == make_la(set, int'(stored_tag(set, way))), $sformatf(
            "%s: slot %0d address %011h, expected %011h", id, n, la,
            make_la(set, int'(stored_tag(set, way)))));
  endfunction

  // ==========================================================================
  // Injection model
  // ==========================================================================
  int inj_writes = 0;
  bit inj_spent = 1'b0;
  int inj_made = 0;
  bit inj_done_due;
  bit inj_done_due_last = 1'b0;

  // Flip of the written row when this write is the one the controls select
  function automatic void inject_write(input int set);
    bit fire;
    int n;
    if (!inj_arm || inj_spent) return;
    inj_writes++;
    n = (inj_interval == 0) ? 1 : int'(inj_interval);
    fire = !inj_repeat || (inj_writes % n == 0);
    if (!fire) return;
    inj_made++;
    if (!inj_repeat) begin
      inj_spent = 1'b1;
      inj_done_due = 1'b1;
    end
    if (inj_word < WAYS) begin
      if (inj_bit < CODE_W) flip_mask[set][inj_word][inj_bit] ^= 1'b1;
      if (inj_double && inj_bit + 1 < CODE_W) flip_mask[set][inj_word][inj_bit+1] ^= 1'b1;
      counted[set][inj_word] = 1'b0;
    end
  endfunction

  function automatic int set_of(input logic [41:0] la);
    return int'(la[3+:SET_W]);
  endfunction

  function automatic logic [TAG_W-1:0] tag_of(input logic [41:0] la);
    return la[41-:TAG_W];
  endfunction

  function automatic logic [2:0] fold(input logic [41:0] la);
    logic [2:0] acc;
    acc = '0;
    for (int i = 0; i < 13; i++) acc ^= la[3*i+3+:3];
    return acc;
  endfunction

  // Lines of slice 0, so the low bits follow the address hash
  function automatic logic [41:0] make_la(input int set, input int tag);
    logic [41:0] la;
    la = '0;
    la[3+:SET_W] = SET_W'(set);
    la[41-:TAG_W] = TAG_W'(tag);
    la[2:0] = fold(la);
    return la;
  endfunction

  function automatic int lowest(input logic [31:0] v);
    for (int i = 0; i < 32; i++) if (v[i]) return i;
    return -1;
  endfunction

  // ==========================================================================
  // Expected outcome of one pass
  // ==========================================================================
  localparam ROW_RS_EMPTY = 0;
  localparam ROW_RS_S = 1;
  localparam ROW_RS_U = 2;
  localparam ROW_RS_O_FWD = 3;
  localparam ROW_RS_O_SELF = 4;
  localparam ROW_RU_EMPTY = 5;
  localparam ROW_RU_ONE = 6;
  localparam ROW_RU_MANY = 7;
  localparam ROW_MU_IN_P = 8;
  localparam ROW_MU_AS_RU = 9;
  localparam ROW_WB_U = 10;
  localparam ROW_WB_O = 11;
  localparam ROW_WB_STALE = 12;
  localparam ROW_EV_IN_P = 13;
  localparam ROW_EV_NOT_P = 14;
  localparam ROW_WAIT_WAY = 15;
  localparam ROW_GRANT_LOADED = 16;
  localparam ROW_GRANT_LATER = 17;
  localparam ROW_MU_DIRTY = 18;
  localparam ROWS = 19;

  string row_name[ROWS] = '{
      "ReadShared I or P-R empty",
      "ReadShared S",
      "ReadShared U other",
      "ReadShared O F not R",
      "ReadShared O F is R",
      "ReadUnique I or P-R empty",
      "ReadUnique one other",
      "ReadUnique two or more",
      "MakeUnique R in P",
      "MakeUnique R not in P",
      "WriteBack U",
      "WriteBack O",
      "WriteBack stale",
      "Evict R in P",
      "Evict R not in P",
      "allocating miss, no way",
      "Grant loaded by P4",
      "Grant left to the tracker",
      "MakeUnique on O, dirty"
  };
  int row_count[ROWS];

  typedef struct {
    int row;
    bit hit;
    int hit_way;
    bit alloc;
    logic [WAYS-1:0] legal;
    bit wait_way;
    bit write;
    logic [1:0] new_state;
    logic [31:0] new_pres;
    logic [4:0] new_fwd;
    bit hold;
    bit snp_valid;
    logic [2:0] snp_op;
    logic [31:0] snp_targets;
    bit fwd_valid;
    logic [4:0] fwd_core;
    bit one_holder;
    bit grant;
    bit rd_now;
    bit rd_nofwd;
    logic [1:0] reply;
    logic [1:0] gstate;
    bit dirty;
    bit need_ack;
  } expect_t;

  function automatic expect_t predict(input logic [3:0] op, input logic [41:0] la,
                                      input logic [4:0] src, input logic [WAYS-1:0] busy);
    expect_t e;
    int set;
    logic [1:0] state;
    logic [31:0] pres;
    logic [31:0] others;
    logic [31:0] req;
    logic [4:0] fwd;
    int holder;
    bit unique_path;

    e = '{default: 0};
    set = set_of(la);
    e.hit_way = -1;
    for (int w = 0; w < WAYS; w++) begin
      if (model_state[set][w] != `CVH_SF_I && model_tag[set][w] == tag_of(la)) begin
        e.hit = 1'b1;
        e.hit_way = w;
      end
    end
    state = e.hit ? model_state[set][e.hit_way] : `CVH_SF_I;
    pres = e.hit ? model_pres[set][e.hit_way] : '0;
    fwd = e.hit ? model_fwd[set][e.hit_way] : '0;
    req = 32'd1 << src;
    others = pres & ~req;
    e.new_state = state;
    e.new_pres = pres;
    e.new_fwd = fwd;
    e.write = e.hit;
    unique_path = 1'b0;

    case (op)
      `CVH_REQ_READ_SHARED: begin
        e.need_ack = 1'b1;
        e.reply = 2'd0;
        if (!e.hit || others == 0) begin
          e.row = ROW_RS_EMPTY;
          e.rd_now = 1'b1;
          e.gstate = `CVH_GSTATE_E;
          e.new_state = `CVH_SF_U;
          e.new_pres = req;
        end else if (state == `CVH_SF_S) begin
          e.row = ROW_RS_S;
          e.snp_valid = 1'b1;
          e.snp_op = `CVH_SNP_SHARED_FWD;
          e.snp_targets = 32'd1 << lowest(others);
          e.rd_nofwd = 1'b1;
          e.gstate = `CVH_GSTATE_S;
          e.new_pres = pres | req;
        end else if (state == `CVH_SF_U) begin
          e.row = ROW_RS_U;
          e.snp_valid = 1'b1;
          e.snp_op = `CVH_SNP_SHARED_FWD;
          e.snp_targets = others;
          e.rd_nofwd = 1'b1;
          e.gstate = `CVH_GSTATE_S;
          e.new_state = `CVH_SF_O;
          e.new_pres = pres | req;
          e.new_fwd = 5'(lowest(others));
        end else if (fwd != src) begin
          e.row = ROW_RS_O_FWD;
          e.snp_valid = 1'b1;
          e.snp_op = `CVH_SNP_SHARED_FWD;
          e.snp_targets = 32'd1 << fwd;
          e.rd_nofwd = 1'b1;
          e.gstate = `CVH_GSTATE_S;
          e.new_pres = pres | req;
        end else begin
          e.row = ROW_RS_O_SELF;
          e.rd_now = 1'b1;
          e.gstate = `CVH_GSTATE_S;
          e.new_pres = pres | req;
        end
      end

      `CVH_REQ_READ_UNIQUE: unique_path = 1'b1;

      `CVH_REQ_MAKE_UNIQUE: begin
        if (e.hit && pres[src]) begin
          e.row = ROW_MU_IN_P;
          e.need_ack = 1'b1;
          e.reply = 2'd1;
          e.dirty = (state == `CVH_SF_O);
          e.snp_valid = (others != 0);
          e.snp_op = `CVH_SNP_INVALIDATE;
          e.snp_targets = others;
          e.new_state = `CVH_SF_U;
          e.new_pres = req;
        end else begin
          unique_path = 1'b1;
        end
      end

      `CVH_REQ_WRITE_BACK: begin
        e.reply = 2'd3;
        if (e.hit && pres[src] && state == `CVH_SF_U) begin
          e.row = ROW_WB_U;
          e.new_state = `CVH_SF_I;
          e.new_pres = '0;
        end else if (e.hit && pres[src] && state == `CVH_SF_O) begin
          e.row = ROW_WB_O;
          e.new_state = (others == 0) ? `CVH_SF_I : `CVH_SF_S;
          e.new_pres = others;
        end else begin
          e.row   = ROW_WB_STALE;
          e.reply = 2'd2;
        end
      end

      default: begin
        e.reply = 2'd2;
        if (e.hit && pres[src]) begin
          e.row = ROW_EV_IN_P;
          e.new_pres = others;
          if (others == 0) e.new_state = `CVH_SF_I;
          else if (state == `CVH_SF_O && fwd == src) e.new_state = `CVH_SF_S;
        end else begin
          e.row = ROW_EV_NOT_P;
        end
      end
    endcase

    if (unique_path) begin
      e.need_ack = 1'b1;
      e.reply = 2'd0;
      e.gstate = `CVH_GSTATE_E;
      e.new_state = `CVH_SF_U;
      e.new_pres = req;
      if (!e.hit || others == 0) begin
        e.row = ROW_RU_EMPTY;
        e.grant = 1'b1;
        e.rd_now = 1'b1;
      end else if ($countones(others) == 1) begin
        e.row = ROW_RU_ONE;
        e.one_holder = 1'b1;
        e.fwd_valid = 1'b1;
        e.fwd_core = 5'(lowest(others));
        e.rd_nofwd = 1'b1;
      end else begin
        e.row = ROW_RU_MANY;
        holder = (state == `CVH_SF_O && fwd != src && pres[fwd]) ? int'(fwd) : lowest(others);
        e.snp_valid = 1'b1;
        e.snp_op = `CVH_SNP_INVALIDATE;
        e.snp_targets = others & ~(32'd1 << holder);
        e.fwd_valid = 1'b1;
        e.fwd_core = 5'(holder);
        e.rd_nofwd = 1'b1;
      end
      if (op == `CVH_REQ_MAKE_UNIQUE) row_count[ROW_MU_AS_RU]++;
    end

    // Way for an allocating miss
    e.alloc = !e.hit && (op == `CVH_REQ_READ_SHARED || op == `CVH_REQ_READ_UNIQUE ||
                         op == `CVH_REQ_MAKE_UNIQUE);
    if (e.alloc) begin
      for (int w = 0; w < WAYS; w++) e.legal[w] = (model_state[set][w] == `CVH_SF_I) && !busy[w];
      if (e.legal == 0) begin
        e = '{default: 0};
        e.row = ROW_WAIT_WAY;
        e.alloc = 1'b1;
        e.wait_way = 1'b1;
        e.hit_way = -1;
      end else begin
        e.write = 1'b1;
      end
    end
    e.hold = e.write && e.new_state != `CVH_SF_I;
    return e;
  endfunction

  // ==========================================================================
  // Passes in flight
  // ==========================================================================
  typedef struct {
    int trk;
    logic [3:0] op;
    logic [41:0] la;
    logic [4:0] src;
    longint start;
    logic [WAYS-1:0] busy;
    bit busy_seen;
    bit predicted;
    bit fg_seen;
    bit fg_ready;
    expect_t e;
    errsum_t es;
    errsum_t es_report;
  } pass_t;

  pass_t passes[$];
  longint last_pass_to_set[SF_SETS];
  longint min_same_set_gap = 1000;
  int passes_done = 0;
  int one_holder_as_fwd = 0;
  int one_holder_as_snoop = 0;

  // Side of the tracker: requests, held ways and releases
  localparam TRK_FREE = 0;
  localparam TRK_OFFERED = 1;
  localparam TRK_PIPE = 2;
  localparam TRK_DONE = 3;
  localparam TRK_WAITING = 4;

  int trk_phase[TRACKERS];
  logic [3:0] trk_op[TRACKERS];
  logic [41:0] trk_la[TRACKERS];
  logic [4:0] trk_src[TRACKERS];
  bit trk_holds[TRACKERS];
  int trk_set[TRACKERS];
  int trk_way[TRACKERS];
  longint trk_wake[TRACKERS];
  bit line_busy[logic [41:0]];
  int pending[$];

  // Candidate offers as driven in the coming cycle
  bit new_offer;
  int new_offer_trk;
  bit rep_offer;
  int rep_offer_trk;

  // Stimulus knobs
  bit in_reset = 1'b1;
  bit random_mode = 1'b0;
  bit drain = 1'b0;
  int new_rate = 50;
  int phantom_rate = 12;
  int fg_ready_rate = 70;
  int release_max = 40;
  int set_pool[$];
  int tag_count = 16;
  int core_pool[$];
  int replay_rate = 60;
  logic [WAYS-1:0] bw_next;

  // Scrub reads seen through their reports
  int scrub_seen[SF_SETS];
  longint scrub_cycle[SF_SETS];

  function automatic void trackers_clear();
    for (int t = 0; t < TRACKERS; t++) begin
      trk_phase[t] = TRK_FREE;
      trk_holds[t] = 1'b0;
      trk_wake[t]  = -1;
    end
    line_busy.delete();
    pending.delete();
    passes.delete();
    new_offer = 1'b0;
    rep_offer = 1'b0;
    for (int s = 0; s < SF_SETS; s++) begin
      last_pass_to_set[s] = -1000;
      scrub_seen[s] = 0;
    end
  endfunction

  function automatic logic [WAYS-1:0] held_ways(input int set);
    logic [WAYS-1:0] v;
    v = '0;
    for (int t = 0; t < TRACKERS; t++) if (trk_holds[t] && trk_set[t] == set) v[trk_way[t]] = 1'b1;
    return v;
  endfunction

  function automatic void release_trk(input int t);
    trk_holds[t] = 1'b0;
    trk_phase[t] = TRK_FREE;
    trk_wake[t]  = -1;
    line_busy.delete(trk_la[t][41:3]);
  endfunction

  // ==========================================================================
  // Recovery sequencer model
  // ==========================================================================
  // With seq_on the bench marks each set found with an uncorrectable entry
  // in one of two slots, answers rcv_drop for a set found while both are
  // full, and releases slot 0 on request. A refused read counts nothing, the
  // read that marks the set counts its entries, and later reads of the set
  // before its release count nothing.
  bit seq_on = 1'b0;
  bit mark_valid[2];
  int mark_set[2];
  int pass_found_set = -1;
  int found_by_pass[SF_SETS];
  int found_by_scrub[SF_SETS];
  int drops = 0;
  int releases = 0;
  bit row_req = 1'b0;
  int row_set = 0;

  assign rcv_drop = seq_on && recover_valid && mark_valid[0] && mark_valid[1] &&
      int'(recover_set) != mark_set[0] && int'(recover_set) != mark_set[1];

  function automatic void sequencer_clear();
    for (int k = 0; k < 2; k++) begin
      mark_valid[k] = 1'b0;
      mark_set[k]   = -1;
    end
    for (int s = 0; s < SF_SETS; s++) begin
      found_by_pass[s]  = 0;
      found_by_scrub[s] = 0;
      uncorr_by_set[s]  = 0;
    end
    row_req = 1'b0;
  endfunction

  function automatic bit marked(input int set);
    return (mark_valid[0] && mark_set[0] == set) || (mark_valid[1] && mark_set[1] == set);
  endfunction

  function automatic bit refused(input int set);
    return seq_on && mark_valid[0] && mark_valid[1] && !marked(set);
  endfunction

  function automatic errsum_t nothing_found();
    errsum_t es;
    es = '{default: 0};
    es.corr_way = -1;
    es.uncorr_way = -1;
    return es;
  endfunction

  // Entries a read of a set with an uncorrectable entry must report. Runs
  // before sequencer() in the cycle of recover_valid, so the marks are those
  // rcv_drop answers with.
  function automatic errsum_t recovery_report(input int set, input errsum_t es_new);
    if (refused(set)) return nothing_found();
    mark_counted(set);
    return es_new;
  endfunction

  // Row written as all invalid by the recovery pass
  function automatic void model_release(input int set);
    for (int w = 0; w < WAYS; w++) begin
      model_state[set][w] = `CVH_SF_I;
      model_tag[set][w]   = '0;
      model_pres[set][w]  = '0;
      model_fwd[set][w]   = '0;
      flip_mask[set][w]   = '0;
      counted[set][w]     = 1'b0;
    end
    dead_set[set] = 1'b0;
  endfunction

  function automatic void sequencer();
    int set;
    set = int'(recover_set);
    if (report_slot(1)[`CVH_ERR_REP_VALID] || report_slot(3)[`CVH_ERR_REP_VALID])
      check(recover_valid, "uncorrectable entry reported without recover_valid");
    if (pass_found_set >= 0)
      check(recover_valid && set == pass_found_set, $sformatf(
            "pass over set %0d with an uncorrectable entry: recover_valid %0d set %0d",
            pass_found_set, recover_valid, set));
    if (recover_valid) begin
      check(err_summary(set).uncorr_count > 0, $sformatf(
            "recover_valid for set %0d, which holds no uncorrectable entry", set));
      if (pass_found_set == set) found_by_pass[set]++;
      else found_by_scrub[set]++;
      if (rcv_drop) drops++;
      else if (!marked(set) && !mark_valid[0]) begin
        mark_valid[0] = 1'b1;
        mark_set[0]   = set;
      end else if (!marked(set)) begin
        mark_valid[1] = 1'b1;
        mark_set[1]   = set;
      end
    end

    // The mark clears in the cycle P0 takes the recovery pass
    if (rcv_row_done) begin
      check(row_req && mark_valid[0] && mark_set[0] == row_set, "rcv_row_done without a request");
      model_release(row_set);
      mark_valid[0] = mark_valid[1];
      mark_set[0]   = mark_set[1];
      mark_valid[1] = 1'b0;
      mark_set[1]   = -1;
      row_req       = 1'b0;
      releases++;
    end
  endfunction

  // ==========================================================================
  // Monitor: runs once per cycle on the values of that cycle
  // ==========================================================================
  function automatic void monitor();
    bit new_fire;
    bit rep_fire;
    int p4;
    int scrub_set;

    // Results
    if (res_valid) begin
      if (passes.size() == 0 || passes[0].start + RESULT_DELAY != cycle) begin
        fail($sformatf("result for tracker %0d with no pass due", res_trk));
      end else begin
        check_result(passes[0]);
        passes.pop_front();
      end
    end
    while (passes.size() > 0 && passes[0].start + RESULT_DELAY <= cycle) begin
      fail($sformatf(
           "no result for tracker %0d accepted in cycle %0d", passes[0].trk, passes[0].start));
      trk_phase[passes[0].trk] = TRK_DONE;
      trk_wake[passes[0].trk]  = cycle + 1;
      passes.pop_front();
    end

    // Busy-way answer and grant offer
    bw_next = '0;
    p4 = -1;
    for (int i = 0; i < passes.size(); i++) begin
      if (passes[i].start + 1 == cycle) begin
        check(int'(bw_set) == set_of(passes[i].la), $sformatf(
              "bw_set %0d in P1 of tracker %0d, expected %0d",
              bw_set,
              passes[i].trk,
              set_of(
                  passes[i].la
              )
              ));
        bw_next = held_ways(set_of(passes[i].la));
        if (random_mode && ($urandom % 100) < phantom_rate)
          bw_next |= WAYS'($urandom & $urandom & $urandom);
        passes[i].busy = bw_next;
        passes[i].busy_seen = 1'b1;
      end
      if (passes[i].start + 4 == cycle) p4 = i;
    end

    inj_done_due = 1'b0;
    if (p4 >= 0) begin
      int set;
      bit writes;
      set = set_of(passes[p4].la);
      passes[p4].e = predict(passes[p4].op, passes[p4].la, passes[p4].src, passes[p4].busy);
      passes[p4].es = err_summary(set);
      passes[p4].es_report = err_summary(set, seq_on);
      passes[p4].predicted = 1'b1;

      // An uncorrectable entry parks the pass, which writes nothing
      if (passes[p4].es.uncorr_count > 0) begin
        dead_set[set] = 1'b1;
        passes[p4].e.grant = 1'b0;
      end
      writes = passes[p4].es.uncorr_count == 0 && !dead_set[set] && !passes[p4].e.wait_way &&
          passes[p4].e.row != ROW_WB_STALE && passes[p4].e.row != ROW_EV_NOT_P;
      writes = writes || (passes[p4].es.uncorr_count == 0 && passes[p4].es.corr_count > 0);
      row_read(set, passes[p4].es, writes, !(seq_on && passes[p4].es.uncorr_count > 0));
      if (writes) inject_write(set);

      if (passes[p4].e.grant) begin
        check(fg_valid && int'(fg_trk) == passes[p4].trk, $sformatf(
              "no Grant offered for tracker %0d (%s)", passes[p4].trk, row_name[passes[p4].e.row]));
      end else begin
        check(!fg_valid, $sformatf(
              "Grant offered for tracker %0d (%s)", passes[p4].trk, row_name[passes[p4].e.row]));
      end
      passes[p4].fg_seen  = fg_valid;
      passes[p4].fg_ready = fg_ready;
    end else begin
      check(!fg_valid, $sformatf("Grant offered for tracker %0d with no pass in P4", fg_trk));
    end

    // inj_done is registered, so it follows the flip by one cycle
    check(inj_done == inj_done_due_last, $sformatf("inj_done %0d, expected %0d", inj_done, inj_done_due_last));
    inj_done_due_last = inj_done_due;

    // Pass reports come with the result, scrub reports on their own
    if (!res_valid) begin
      check(!report_slot(0)[`CVH_ERR_REP_VALID] && !report_slot(1)[`CVH_ERR_REP_VALID],
            "pass error reported without a result");
    end

    // Scrub reads seen through a report, or under the sequencer through a
    // recover_valid with no pass behind it, because a refused read and a
    // reread of a marked set report nothing
    scrub_set = -1;
    if (report_slot(2)[`CVH_ERR_REP_VALID] || report_slot(3)[`CVH_ERR_REP_VALID]) begin
      logic [41:0] la;
      la = report_slot(2)[`CVH_ERR_REP_VALID] ? report_slot(2)[`CVH_ERR_REP_LA] :
          report_slot(3)[`CVH_ERR_REP_LA];
      scrub_set = int'(la[3+:SET_W]);
      scrub_reports++;
    end else if (seq_on && recover_valid && int'(recover_set) != pass_found_set) begin
      scrub_set = int'(recover_set);
    end
    if (scrub_set >= 0) begin
      errsum_t es;
      errsum_t report;
      es = err_summary(scrub_set);
      report = err_summary(scrub_set, seq_on);
      scrub_seen[scrub_set]++;
      scrub_cycle[scrub_set] = cycle;
      if (es.corr_count == 0 && es.uncorr_count == 0)
        fail($sformatf("scrub read of set %0d, which holds no flipped bit", scrub_set));
      if (seq_on && es.uncorr_count > 0) report = recovery_report(scrub_set, report);
      check_report(2, report, scrub_set, 0, $sformatf("scrub of set %0d", scrub_set));
      check_report(3, report, scrub_set, 0, $sformatf("scrub of set %0d", scrub_set));
      if (es.uncorr_count > 0) dead_set[scrub_set] = 1'b1;
      row_read(scrub_set, es, 1'b0, !(seq_on && es.uncorr_count > 0));
    end
    if (!seq_on) begin
      check(recover_valid == (report_slot(1)[`CVH_ERR_REP_VALID] ||
                              report_slot(3)[`CVH_ERR_REP_VALID]), $sformatf(
            "recover_valid %0d with uncorrectable reports %0d %0d", recover_valid,
            report_slot(1)[`CVH_ERR_REP_VALID], report_slot(3)[`CVH_ERR_REP_VALID]));
      if (recover_valid)
        check(recover_set == report_slot(report_slot(1)[`CVH_ERR_REP_VALID] ? 1 : 3)[`CVH_ERR_REP_LA]
              [3+:SET_W], $sformatf("recover_set %0d", recover_set));
    end else begin
      sequencer();
    end
    pass_found_set = -1;

    // Candidates taken this cycle
    new_fire = new_valid && new_ready;
    rep_fire = rep_valid && rep_ready;
    if ((new_fire || rep_fire) && !init_done) fail("lookup accepted before init_done");
    if (new_fire && rep_fire) fail("both candidates taken in one cycle");
    if (new_fire) accept(new_offer_trk, 1'b0);
    else if (rep_fire) accept(rep_offer_trk, 1'b1);
  endfunction

  function automatic void accept(input int t, input bit from_rep);
    pass_t p;
    int set;
    p = '{default: 0};
    p.trk = t;
    p.op = trk_op[t];
    p.la = trk_la[t];
    p.src = trk_src[t];
    p.start = cycle;
    set = set_of(p.la);
    if (cycle - last_pass_to_set[set] < min_same_set_gap)
      min_same_set_gap = cycle - last_pass_to_set[set];
    check(
        cycle - last_pass_to_set[set] >= 4, $sformatf(
        "set %0d taken %0d cycles after the previous pass to it", set, cycle - last_pass_to_set[set]
        ));
    last_pass_to_set[set] = cycle;
    passes.push_back(p);
    trk_phase[t] = TRK_PIPE;
    if (from_rep) begin
      rep_offer = 1'b0;
      foreach (pending[i]) begin
        if (pending[i] == t) begin
          pending.delete(i);
          break;
        end
      end
    end else begin
      new_offer = 1'b0;
    end
  endfunction

  function automatic void check_result(input pass_t p);
    expect_t e;
    errsum_t report;
    string id;
    int set;
    int way;
    bit snoops_ok;

    set = set_of(p.la);
    id  = $sformatf("tracker %0d op %0d set %0d src %0d", p.trk, p.op, set, p.src);
    check(int'(res_trk) == p.trk, $sformatf("res_trk %0d, expected %0d", res_trk, p.trk));
    check(int'(res_set) == set, $sformatf("%s: res_set %0d", id, res_set));
    if (!p.predicted) begin
      fail($sformatf("%s: no P4 cycle seen", id));
      return;
    end
    e = p.e;
    passes_done++;
    report = p.es_report;
    if (seq_on && p.es.uncorr_count > 0) report = recovery_report(set, p.es_report);
    check_report(0, report, set, p.trk, id);
    check_report(1, report, set, p.trk, id);
    if (p.es.uncorr_count > 0) pass_found_set = set;
    if (p.es.uncorr_count > 0) begin
      check(res_wait_park && !res_wait_way && !res_hold_way && !res_snp_valid && !res_fwd_valid &&
            res_grant == 2'd0, $sformatf(
            "%s: uncorrectable entry, park %0d wait %0d hold %0d snoop %0d fwd %0d grant %0d", id,
            res_wait_park, res_wait_way, res_hold_way, res_snp_valid, res_fwd_valid, res_grant));
    end else begin
      check(!res_wait_park, $sformatf("%s: parked without an uncorrectable entry", id));
    end
    if (dead_set[set]) begin
      trk_phase[p.trk] = TRK_DONE;
      trk_wake[p.trk]  = cycle + 1;
      return;
    end
    id = {id, " (", row_name[e.row], ")"};
    row_count[e.row]++;
    if (e.grant) row_count[p.fg_ready?ROW_GRANT_LOADED : ROW_GRANT_LATER]++;
    if (e.row == ROW_MU_IN_P && e.dirty) row_count[ROW_MU_DIRTY]++;

    // No victim entry is ever free here, so a miss that would recall waits
    // for an entry; this bench does not exercise recall itself
    check((res_wait_way || res_wait_free) == e.wait_way,
          $sformatf("%s: res_wait_way %0d res_wait_free %0d", id, res_wait_way, res_wait_free));
    check(res_hold_way == e.hold, $sformatf("%s: res_hold_way %0d", id, res_hold_way));
    way = e.hit ? e.hit_way : int'(res_way);
    if (e.hold && e.hit)
      check(int'(res_way) == e.hit_way, $sformatf(
            "%s: res_way %0d, hit way %0d", id, res_way, e.hit_way));
    if (e.write && !e.hit)
      check(res_way < WAYS && e.legal[res_way], $sformatf(
            "%s: allocated way %0d, free and not busy ways %03h", id, res_way, e.legal));

    if (e.one_holder) begin
      if (res_snp_valid) one_holder_as_snoop++;
      else one_holder_as_fwd++;
      snoops_ok = (!res_snp_valid && res_fwd_valid && res_fwd_core == e.fwd_core) ||
          (res_snp_valid && !res_fwd_valid && res_snp_op == `CVH_SNP_UNIQUE_FWD &&
           res_snp_targets == (32'd1 << e.fwd_core));
      check(snoops_ok, $sformatf(
            "%s: snoop %0d op %0d targets %08h fwd %0d core %0d, expected SnpUniqueFwd to %0d",
            id,
            res_snp_valid,
            res_snp_op,
            res_snp_targets,
            res_fwd_valid,
            res_fwd_core,
            e.fwd_core
            ));
    end else begin
      check(res_snp_valid == e.snp_valid, $sformatf("%s: res_snp_valid %0d", id, res_snp_valid));
      if (e.snp_valid && res_snp_valid) begin
        check(res_snp_op == e.snp_op, $sformatf(
              "%s: snoop op %0d, expected %0d", id, res_snp_op, e.snp_op));
        check(res_snp_targets == e.snp_targets, $sformatf(
              "%s: snoop targets %08h, expected %08h", id, res_snp_targets, e.snp_targets));
      end
      check(res_fwd_valid == e.fwd_valid, $sformatf("%s: res_fwd_valid %0d", id, res_fwd_valid));
      if (e.fwd_valid && res_fwd_valid)
        check(res_fwd_core == e.fwd_core, $sformatf(
              "%s: res_fwd_core %0d, expected %0d", id, res_fwd_core, e.fwd_core));
    end

    check(res_grant == (e.grant ? (p.fg_ready ? 2'd1 : 2'd2) : 2'd0), $sformatf(
          "%s: res_grant %0d with fg_ready %0d", id, res_grant, p.fg_ready));
    check(res_rd_now == e.rd_now, $sformatf("%s: res_rd_now %0d", id, res_rd_now));
    check(res_rd_nofwd == e.rd_nofwd, $sformatf("%s: res_rd_nofwd %0d", id, res_rd_nofwd));
    if (!e.wait_way) begin
      check(res_reply == e.reply, $sformatf(
            "%s: res_reply %0d, expected %0d", id, res_reply, e.reply));
      check(res_need_ack == e.need_ack, $sformatf("%s: res_need_ack %0d", id, res_need_ack));
      if (e.reply == 2'd0)
        check(res_gstate == e.gstate, $sformatf(
              "%s: res_gstate %0d, expected %0d", id, res_gstate, e.gstate));
      if (e.reply == 2'd1)
        check(res_dirty == e.dirty, $sformatf(
              "%s: res_dirty %0d, expected %0d", id, res_dirty, e.dirty));
    end

    // Reference update, following the design's way so one fault is reported once
    if (e.write && way >= 0 && way < WAYS) begin
      model_state[set][way] = e.new_state;
      model_tag[set][way]   = tag_of(p.la);
      model_pres[set][way]  = e.new_pres;
      model_fwd[set][way]   = e.new_fwd;
    end

    // Tracker side
    if (e.wait_way) begin
      trk_phase[p.trk] = TRK_WAITING;
      trk_wake[p.trk]  = cycle + 4 + ($urandom % 30);
    end else begin
      trk_phase[p.trk] = TRK_DONE;
      trk_holds[p.trk] = res_hold_way;
      trk_set[p.trk]   = set;
      trk_way[p.trk]   = int'(res_way);
      trk_wake[p.trk]  = cycle + 1 + ($urandom % (release_max + 1));
      if (random_mode && ($urandom % 16) == 0) trk_wake[p.trk] += 150;
    end
  endfunction

  // ==========================================================================
  // Tracker-side stimulus
  // ==========================================================================
  function automatic void service();
    for (int t = 0; t < TRACKERS; t++) begin
      if (trk_wake[t] >= 0 && trk_wake[t] <= cycle) begin
        if (trk_phase[t] == TRK_DONE) begin
          release_trk(t);
        end else if (trk_phase[t] == TRK_WAITING) begin
          if (!drain && ($urandom % 100) < replay_rate) begin
            trk_phase[t] = TRK_OFFERED;
            trk_wake[t]  = -1;
            pending.push_back(t);
          end else begin
            release_trk(t);
          end
        end
      end
    end
  endfunction

  function automatic void generate_offers();
    int t;
    int tries;
    logic [41:0] la;
    int op_pick;

    // A new candidate lives for one cycle, then waits as a pending lookup
    if (new_offer) begin
      pending.push_back(new_offer_trk);
      new_offer = 1'b0;
    end
    if (!drain && ($urandom % 100) < new_rate) begin
      t = -1;
      for (int k = 0; k < TRACKERS; k++) begin
        int c;
        c = int'(($urandom + k) % TRACKERS);
        if (trk_phase[c] == TRK_FREE) begin
          t = c;
          break;
        end
      end
      if (t >= 0) begin
        tries = 0;
        do begin
          la = make_la(set_pool[$urandom%set_pool.size()], int'($urandom % tag_count) + 1);
          tries++;
        end while (line_busy.exists(
            la[41:3]
        ) && tries < 8);
        if (!line_busy.exists(la[41:3])) begin
          op_pick = int'($urandom % 100);
          trk_op[t] = (op_pick < 30) ? `CVH_REQ_READ_SHARED :
                      (op_pick < 48) ? `CVH_REQ_READ_UNIQUE :
                      (op_pick < 64) ? `CVH_REQ_MAKE_UNIQUE :
                      (op_pick < 80) ? `CVH_REQ_WRITE_BACK : `CVH_REQ_EVICT;
          trk_la[t] = la;
          trk_src[t] = 5'(core_pool[$urandom%core_pool.size()]);
          trk_phase[t] = TRK_OFFERED;
          line_busy[la[41:3]] = 1'b1;
          new_offer = 1'b1;
          new_offer_trk = t;
        end
      end
    end

    // Pending lookups, round-robin with an occasional switch
    if (pending.size() > 0 && (!rep_offer || ($urandom % 8) == 0)) begin
      rep_offer = 1'b1;
      rep_offer_trk = pending[$urandom%pending.size()];
    end
  endfunction

  // ==========================================================================
  // Clocking: sample in the middle of the cycle, drive after the edge
  // ==========================================================================
  always @(negedge clk) begin
    if (!in_reset) begin
      monitor();
      service();
      if (random_mode) generate_offers();
    end
  end

  always @(posedge clk) begin
    #1;
    cycle++;
    new_valid <= new_offer;
    new_trk <= 6'(new_offer_trk);
    new_opcode <= trk_op[new_offer_trk];
    new_la <= trk_la[new_offer_trk];
    new_src <= trk_src[new_offer_trk];
    rep_valid <= rep_offer;
    rep_trk <= 6'(rep_offer_trk);
    rep_opcode <= trk_op[rep_offer_trk];
    rep_la <= trk_la[rep_offer_trk];
    rep_src <= trk_src[rep_offer_trk];
    bw_ways <= bw_next;
    fg_ready <= (($urandom % 100) < fg_ready_rate);
    rcv_park_valid <= {mark_valid[1], mark_valid[0]};
    rcv_park_set <= {SET_W'(mark_set[1]), SET_W'(mark_set[0])};
    rcv_row_req <= row_req;
    rcv_row_set <= SET_W'(row_set);
  end

  // Test code runs after the cycle's inputs are driven
  task automatic tick();
    @(posedge clk);
    #2;
  endtask

  task automatic ticks(input int n);
    repeat (n) tick();
  endtask

  task automatic reset_and_init(input bit hold_candidate);
    int waited;
    rst_n <= 1'b0;
    in_reset = 1'b1;
    trackers_clear();
    model_clear();
    sequencer_clear();
    ticks(5);
    rst_n <= 1'b1;
    in_reset = 1'b0;
    // A candidate waits at P0 through initialization
    if (hold_candidate) begin
      trk_op[0] = `CVH_REQ_READ_UNIQUE;
      trk_la[0] = make_la(1, 7);
      trk_src[0] = 5'd2;
      trk_phase[0] = TRK_OFFERED;
      line_busy[trk_la[0][41:3]] = 1'b1;
      new_offer = 1'b1;
      new_offer_trk = 0;
      trk_op[63] = `CVH_REQ_EVICT;
      trk_la[63] = make_la(2, 7);
      trk_src[63] = 5'd4;
      trk_phase[63] = TRK_OFFERED;
      line_busy[trk_la[63][41:3]] = 1'b1;
      rep_offer = 1'b1;
      rep_offer_trk = 63;
      pending.push_back(63);
    end
    waited = 0;
    while (!init_done && waited < SF_SETS / 4 + 200) begin
      tick();
      waited++;
    end
    check(init_done, $sformatf("init_done not seen %0d cycles after reset", waited));
    check(waited <= SF_SETS / 4 + 64, $sformatf("initialization took %0d cycles", waited));
    $display("INFO initialization %0d cycles after reset for %0d sets", waited, SF_SETS);
  endtask

  task automatic wait_idle(input int limit);
    int n;
    n = 0;
    while ((passes.size() > 0 || new_offer || rep_offer || pending.size() > 0) && n < limit) begin
      tick();
      n++;
    end
    check(n < limit, $sformatf(
          "pipeline not idle after %0d cycles (%0d passes, %0d pending)",
          limit,
          passes.size(),
          pending.size()
          ));
  endtask

  // Offer one request and wait until P0 takes it
  task automatic lookup(input int t, input logic [3:0] op, input logic [41:0] la,
                        input logic [4:0] src, input bit on_rep);
    int n;
    trk_op[t] = op;
    trk_la[t] = la;
    trk_src[t] = src;
    trk_phase[t] = TRK_OFFERED;
    line_busy[la[41:3]] = 1'b1;
    if (on_rep) begin
      rep_offer = 1'b1;
      rep_offer_trk = t;
      pending.push_back(t);
    end else begin
      new_offer = 1'b1;
      new_offer_trk = t;
    end
    n = 0;
    while (trk_phase[t] == TRK_OFFERED && n < 400) begin
      tick();
      n++;
    end
    check(n < 400, $sformatf("lookup of tracker %0d never taken", t));
  endtask

  function automatic int free_trk();
    for (int t = 1; t < TRACKERS; t++) if (trk_phase[t] == TRK_FREE) return t;
    return -1;
  endfunction

  task automatic lookup_any(input logic [3:0] op, input logic [41:0] la, input logic [4:0] src);
    int t;
    while (free_trk() < 0 || line_busy.exists(la[41:3])) tick();
    t = free_trk();
    lookup(t, op, la, src, 1'b0);
  endtask

  // ==========================================================================
  // Tests
  // ==========================================================================
  task automatic run_random(input int length);
    longint stop;
    random_mode = 1'b1;
    drain = 1'b0;
    stop = cycle + length;
    while (cycle < stop) tick();
    drain = 1'b1;
    wait_idle(3000);
    while (passes.size() > 0) tick();
    random_mode = 1'b0;
    drain = 1'b0;
  endtask

  task automatic test_init();
    reset_and_init(1'b1);
    wait_idle(200);
    ticks(60);
    // Every set: allocate, hit from a second core, then empty it again
    for (int s = 0; s < SF_SETS; s++) lookup_any(`CVH_REQ_READ_SHARED, make_la(s, 5), 5'd3);
    for (int s = 0; s < SF_SETS; s++) lookup_any(`CVH_REQ_READ_SHARED, make_la(s, 5), 5'd4);
    for (int s = 0; s < SF_SETS; s++) lookup_any(`CVH_REQ_EVICT, make_la(s, 5), 5'd3);
    for (int s = 0; s < SF_SETS; s++) lookup_any(`CVH_REQ_EVICT, make_la(s, 5), 5'd4);
    for (int s = 0; s < SF_SETS; s++) lookup_any(`CVH_REQ_READ_UNIQUE, make_la(s, 6), 5'd9);
    wait_idle(400);
    check(init_done, "init_done fell after initialization");
  endtask

  task automatic test_interlock();
    int order[$];
    int set_a;
    int set_b;
    longint taken_a;
    reset_and_init(1'b0);
    release_max = 2;

    // Back-to-back passes to one set on both candidates
    set_a = 9;
    for (int i = 0; i < 24; i++) begin
      int t1;
      int t2;
      t1 = free_trk();
      trk_phase[t1] = TRK_OFFERED;
      t2 = free_trk();
      trk_phase[t1] = TRK_FREE;
      if (t1 < 0 || t2 < 0) begin
        tick();
        continue;
      end
      trk_op[t1]  = (i % 3 == 0) ? `CVH_REQ_READ_UNIQUE : `CVH_REQ_READ_SHARED;
      trk_la[t1]  = make_la(set_a, 1 + (i % 5));
      trk_src[t1] = 5'(i % 7);
      trk_op[t2]  = (i % 2 == 0) ? `CVH_REQ_EVICT : `CVH_REQ_MAKE_UNIQUE;
      trk_la[t2]  = make_la(set_a, 6 + (i % 5));
      trk_src[t2] = 5'((i + 3) % 7);
      if (line_busy.exists(trk_la[t1][41:3]) || line_busy.exists(trk_la[t2][41:3])) begin
        tick();
        continue;
      end
      line_busy[trk_la[t1][41:3]] = 1'b1;
      line_busy[trk_la[t2][41:3]] = 1'b1;
      trk_phase[t1] = TRK_OFFERED;
      trk_phase[t2] = TRK_OFFERED;
      new_offer = 1'b1;
      new_offer_trk = t1;
      rep_offer = 1'b1;
      rep_offer_trk = t2;
      pending.push_back(t2);
      while (trk_phase[t1] == TRK_OFFERED || trk_phase[t2] == TRK_OFFERED) tick();
    end
    wait_idle(400);
    $display("INFO closest passes to one set: %0d cycles apart", min_same_set_gap);

    // A held candidate is overtaken by one to another set, on either port
    for (int round = 0; round < 4; round++) begin
      int t_first;
      int t_held;
      int t_other;
      longint held_at;
      longint other_at;
      bit first_on_rep;
      ticks(20);
      first_on_rep = round[0];
      set_a = 17 + round;
      set_b = 42 + round * 5;
      t_first = free_trk();
      trk_phase[t_first] = TRK_OFFERED;
      t_held = free_trk();
      trk_phase[t_held] = TRK_OFFERED;
      t_other = free_trk();
      trk_phase[t_first] = TRK_FREE;
      lookup(t_first, `CVH_REQ_READ_SHARED, make_la(set_a, 1), 5'd1, first_on_rep);
      taken_a = cycle;
      trk_op[t_held] = `CVH_REQ_READ_SHARED;
      trk_la[t_held] = make_la(set_a, 2);
      trk_src[t_held] = 5'd2;
      trk_op[t_other] = `CVH_REQ_READ_UNIQUE;
      trk_la[t_other] = make_la(set_b, 3);
      trk_src[t_other] = 5'd3;
      trk_phase[t_held] = TRK_OFFERED;
      trk_phase[t_other] = TRK_OFFERED;
      line_busy[trk_la[t_held][41:3]] = 1'b1;
      line_busy[trk_la[t_other][41:3]] = 1'b1;
      if (round < 2) begin
        new_offer = 1'b1;
        new_offer_trk = t_held;
        rep_offer = 1'b1;
        rep_offer_trk = t_other;
        pending.push_back(t_other);
      end else begin
        rep_offer = 1'b1;
        rep_offer_trk = t_held;
        pending.push_back(t_held);
        new_offer = 1'b1;
        new_offer_trk = t_other;
      end
      held_at  = -1;
      other_at = -1;
      for (int n = 0; n < 40 && (held_at < 0 || other_at < 0); n++) begin
        tick();
        if (held_at < 0 && trk_phase[t_held] != TRK_OFFERED) held_at = cycle;
        if (other_at < 0 && trk_phase[t_other] != TRK_OFFERED) other_at = cycle;
      end
      check(other_at >= 0 && held_at >= 0, "held or other candidate never taken");
      check(other_at < held_at, $sformatf(
            "round %0d: set %0d candidate taken in cycle %0d, after the held set %0d in %0d",
            round,
            set_b,
            other_at,
            set_a,
            held_at
            ));
      check(other_at <= taken_a + 2, $sformatf(
            "round %0d: other set taken %0d cycles after the first pass", round, other_at - taken_a
            ));
      wait_idle(200);
    end
  endtask

  // Flip one bit of a row index in all four banks, between passes
  task automatic upset(input int row, input int bit_index);
    upset_row   = row;
    upset_bit   = bit_index;
    upset_valid = 1'b1;
    tick();
    upset_valid = 1'b0;
    for (int b = 0; b < 4; b++) begin
      flip_mask[row*4+b][bit_index/CODE_W][bit_index%CODE_W] ^= 1'b1;
      counted[row*4+b][bit_index/CODE_W] = 1'b0;
    end
  endtask

  function automatic bit masks_clear(input bit skip_dead);
    for (int s = 0; s < SF_SETS; s++)
      for (int w = 0; w < WAYS; w++)
        if (flip_mask[s][w] != '0 && !(skip_dead && dead_set[s])) return 1'b0;
    return 1'b1;
  endfunction

  task automatic test_ecc();
    int row;
    int sets[4];
    int ways[$];
    int bit_index;
    int src_next;
    int expected;
    reset_and_init(1'b0);
    release_max = 2;
    row = 5 % (SF_SETS / 4);
    for (int b = 0; b < 4; b++) sets[b] = row * 4 + b;

    // Three lines in every set of the row
    for (int b = 0; b < 4; b++)
      for (int k = 0; k < 3; k++) lookup_any(`CVH_REQ_READ_SHARED, make_la(sets[b], 10 + k), 5'd1);
    wait_idle(200);
    src_next = 2;
    expected = 0;

    // Single-bit upsets in one to four entries of the row, data and check
    // bits alike. Each pass counts every corrected entry and writes the row
    // back, so the pass after it finds nothing.
    for (int round = 0; round < 12; round++) begin
      ticks(40);
      ways.delete();
      for (int k = 0; k <= round % 4; k++) begin
        int w;
        do w = int'($urandom % WAYS); while (w inside {ways});
        ways.push_back(w);
        bit_index = w * CODE_W + int'($urandom % CODE_W);
        if (round == 3) bit_index = w * CODE_W + CODE_W - 1;
        upset(row, bit_index);
      end
      expected += 4 * ways.size();
      for (int b = 0; b < 4; b++)
      lookup_any(`CVH_REQ_READ_SHARED, make_la(sets[b], 10 + (round % 3)), 5'(src_next));
      src_next = (src_next + 1) % 32;
      wait_idle(200);
      ticks(8);
      check(masks_clear(1'b0), $sformatf("round %0d: flipped bits left after the passes", round));
      for (int b = 0; b < 4; b++) lookup_any(`CVH_REQ_EVICT, make_la(sets[b], 20), 5'd31);
      wait_idle(200);
    end
    check(corr_counted == expected, $sformatf(
          "%0d corrected entries counted, %0d upset", corr_counted, expected));

    // A corrected entry and an uncorrectable one in the same pass
    ticks(40);
    upset(row, 7 * CODE_W + 4);
    bit_index = 2 * CODE_W + int'($urandom % (CODE_W - 1));
    upset(row, bit_index);
    upset(row, bit_index + 1);
    for (int b = 0; b < 4; b++) lookup_any(`CVH_REQ_EVICT, make_la(sets[b], 10), 5'd30);
    wait_idle(200);
    ticks(8);
    check(uncorr_counted == 4, $sformatf("%0d uncorrectable entries counted, 4 upset",
                                         uncorr_counted));
    check(corr_counted == expected + 4, $sformatf(
          "%0d corrected entries counted, %0d upset", corr_counted, expected + 4));

    // The row is left as found, so the next pass sees the same errors
    for (int b = 0; b < 4; b++) lookup_any(`CVH_REQ_READ_UNIQUE, make_la(sets[b], 11), 5'd29);
    wait_idle(200);
    ticks(8);
    check(uncorr_counted == 8, $sformatf("%0d uncorrectable entries counted after the second pass",
                                         uncorr_counted));
    $display("INFO %0d corrected and %0d uncorrectable entries reported", corr_counted,
             uncorr_counted);
  endtask

  // Scrub every set once on an idle pipeline and check the spacing of the reads
  task automatic scrub_full_pass(input int rate, input bit every_set);
    int earlier[SF_SETS];
    int first;
    for (int s = 0; s < SF_SETS; s++) earlier[s] = scrub_seen[s];
    scrub_rate = 16'(rate);
    scrub_en   = 1'b1;
    ticks(SF_SETS * rate + 40);
    scrub_en = 1'b0;
    ticks(12);
    if (every_set) begin
      first = -1;
      for (int s = 0; s < SF_SETS; s++) begin
        check(scrub_seen[s] == earlier[s] + 1, $sformatf(
              "set %0d scrubbed %0d times in one pass", s, scrub_seen[s] - earlier[s]));
        if (first < 0 || scrub_cycle[s] < scrub_cycle[first]) first = s;
      end
      // Reads are RATE cycles apart, in ascending order of set
      for (int k = 1; k < SF_SETS; k++) begin
        int a;
        int b;
        a = (first + k - 1) % SF_SETS;
        b = (first + k) % SF_SETS;
        check(scrub_cycle[b] - scrub_cycle[a] == rate, $sformatf(
              "scrub of set %0d %0d cycles after set %0d, rate %0d", b,
              scrub_cycle[b] - scrub_cycle[a], a, rate));
      end
    end
    check(masks_clear(1'b1), "flipped bits left after a full scrub pass");
  endtask

  // One single-bit upset in every row
  task automatic upset_all_rows();
    for (int r = 0; r < SF_SETS / 4; r++) upset(r, int'($urandom % ROW_W));
  endtask

  task automatic test_scrub(input int length);
    int seen;
    reset_and_init(1'b0);
    release_max = 4;
    for (int k = 0; k < 60; k++)
    lookup_any(k % 2 ? `CVH_REQ_READ_SHARED : `CVH_REQ_READ_UNIQUE,
               make_la(int'($urandom % SF_SETS), k + 1), 5'(k % 32));
    wait_idle(400);
    ticks(20);

    // A full pass corrects every set and writes it back, the next finds nothing
    upset_all_rows();
    scrub_full_pass(3, 1'b1);
    check(scrub_reports == SF_SETS, $sformatf("%0d scrub reports, %0d sets", scrub_reports,
                                              SF_SETS));
    check(corr_counted == SF_SETS, $sformatf("%0d corrected entries counted", corr_counted));
    scrub_full_pass(1, 1'b0);
    check(scrub_reports == SF_SETS, "scrubber reported errors after the rows were written back");

    // Rate 0 and a cleared enable both stop the scrubber
    upset_all_rows();
    seen = scrub_reports;
    scrub_rate = 16'd0;
    scrub_en   = 1'b1;
    ticks(4 * SF_SETS);
    check(scrub_reports == seen, "scrubber ran at rate 0");
    scrub_rate = 16'd1;
    scrub_en   = 1'b0;
    ticks(4 * SF_SETS);
    check(scrub_reports == seen, "scrubber ran while disabled");
    scrub_full_pass(2, 1'b1);

    // Lookups and scrub reads together: the scrubber takes idle slots only
    upset_all_rows();
    scrub_rate = 16'd1;
    scrub_en   = 1'b1;
    set_stimulus(10, 1'b0, 6);
    tag_count = 14;
    new_rate = 50;
    run_random(length);
    scrub_en = 1'b0;
    ticks(20);
    scrub_full_pass(1, 1'b0);
    check(masks_clear(1'b0), "flipped bits left after traffic and a scrub pass");

    // An uncorrectable entry is reported by the scrubber, raises the recovery
    // request and stays, so the next scrub read reports it again
    upset(3, 5 * CODE_W + 10);
    upset(3, 5 * CODE_W + 11);
    for (int pass = 0; pass < 2; pass++) begin
      int earlier[4];
      for (int b = 0; b < 4; b++) earlier[b] = scrub_seen[12+b];
      scrub_full_pass(1, 1'b0);
      for (int b = 0; b < 4; b++)
        check(scrub_seen[12+b] > earlier[b], $sformatf(
              "scrub pass %0d: uncorrectable entry of set %0d not reported", pass, 12 + b));
    end
    $display("INFO %0d scrub reports, %0d corrected and %0d uncorrectable entries", scrub_reports,
             corr_counted, uncorr_counted);
  endtask

  // Cycles from a start of the scrubber to its first report. Row 0 of every
  // bank is upset at once, so sets 0 to 3 report when they are read.
  task automatic first_scrub(input int rate, input bit after_reset, output longint delay,
                             output int set);
    longint start;
    int earlier;
    scrub_rate = 16'(rate);
    scrub_en   = after_reset;
    reset_and_init(1'b0);
    if (!after_reset) begin
      ticks(3 * rate + 50);
      check(scrub_reports_total() == 0, "scrubber reported with SCRUB_EN clear");
    end
    upset(0, 9);
    earlier = scrub_reports;
    if (!after_reset) scrub_en = 1'b1;
    start = cycle;
    while (scrub_reports == earlier && cycle - start < 70000) tick();
    delay = -1;
    set   = -1;
    for (int s = 0; s < 4; s++)
      if (scrub_seen[s] > 0 && (set < 0 || scrub_cycle[s] < scrub_cycle[set])) set = s;
    if (set >= 0) delay = scrub_cycle[set] - start;
    check(set == 0, $sformatf("first scrub read after %0d cycles reported set %0d, expected 0",
                              delay, set));
    scrub_en = 1'b0;
    ticks(4 * rate + 12);
  endtask

  function automatic int scrub_reports_total();
    int n;
    n = 0;
    for (int s = 0; s < SF_SETS; s++) n += scrub_seen[s];
    return n;
  endfunction

  // The first scrub read is due RATE cycles after initialization ends or
  // after SCRUB_EN is set, so two rates move it by their difference
  task automatic test_scrub_start();
    int rates[2] = '{20, 45};
    longint delay[2][2];
    int set;
    for (int from = 0; from < 2; from++) begin
      string start;
      if (from == 0) start = "initialization";
      else start = "SCRUB_EN";
      for (int r = 0; r < 2; r++) begin
        first_scrub(rates[r], from == 0, delay[from][r], set);
        $display("INFO first scrub report %0d cycles after %s at rate %0d", delay[from][r], start,
                 rates[r]);
      end
      check(delay[from][0] >= 0 && delay[from][1] - delay[from][0] == rates[1] - rates[0],
            $sformatf("first scrub report after %s at %0d and %0d cycles for rates %0d and %0d",
                      start, delay[from][0], delay[from][1], rates[0], rates[1]));
    end
  endtask

  task automatic arm_injection(input int word, input int bit_index, input bit double_bit,
                               input bit repeat_mode, input int interval);
    inj_word     = 4'(word);
    inj_bit      = 7'(bit_index);
    inj_double   = double_bit;
    inj_repeat   = repeat_mode;
    inj_interval = 16'(interval);
    inj_writes   = 0;
    inj_spent    = 1'b0;
    inj_arm      = 1'b1;
  endtask

  task automatic test_inject(input int length);
    int made;
    reset_and_init(1'b0);
    release_max = 2;

    // One flip on the next write, counted as one corrected entry when read
    arm_injection(4, 17, 1'b0, 1'b0, 1000);
    lookup_any(`CVH_REQ_READ_SHARED, make_la(12, 3), 5'd6);
    wait_idle(200);
    check(inj_made == 1, $sformatf("%0d injections after the first write", inj_made));
    lookup_any(`CVH_REQ_READ_SHARED, make_la(13, 3), 5'd6);
    wait_idle(200);
    inj_arm = 1'b0;
    ticks(4);
    lookup_any(`CVH_REQ_READ_SHARED, make_la(12, 3), 5'd7);
    wait_idle(200);
    check(corr_counted == 1, $sformatf("%0d corrected entries after one injection", corr_counted));
    check(masks_clear(1'b0), "injected flip not corrected by the next pass");

    // A check bit of the way the pass writes
    arm_injection(0, CODE_W - 3, 1'b0, 1'b0, 1000);
    lookup_any(`CVH_REQ_READ_UNIQUE, make_la(40, 9), 5'd8);
    wait_idle(200);
    inj_arm = 1'b0;
    lookup_any(`CVH_REQ_READ_SHARED, make_la(40, 9), 5'd9);
    wait_idle(200);
    check(corr_counted == 2, $sformatf("%0d corrected entries after two injections", corr_counted));

    // A bit past the codeword flips nothing
    arm_injection(2, CODE_W, 1'b0, 1'b0, 1000);
    lookup_any(`CVH_REQ_READ_SHARED, make_la(41, 9), 5'd8);
    wait_idle(200);
    inj_arm = 1'b0;
    lookup_any(`CVH_REQ_READ_SHARED, make_la(41, 9), 5'd9);
    wait_idle(200);
    check(inj_made == 3 && corr_counted == 2, "injection past the codeword changed the entry");

    // Two adjacent bits make the entry uncorrectable
    arm_injection(6, 30, 1'b1, 1'b0, 1000);
    lookup_any(`CVH_REQ_READ_SHARED, make_la(50, 2), 5'd3);
    wait_idle(200);
    inj_arm = 1'b0;
    lookup_any(`CVH_REQ_EVICT, make_la(50, 2), 5'd3);
    wait_idle(200);
    check(uncorr_counted == 1, $sformatf("%0d uncorrectable entries after a double injection",
                                         uncorr_counted));

    // Every N-th write under traffic, then one full scrub pass counts them all
    made = inj_made;
    arm_injection(int'($urandom % WAYS), int'($urandom % CODE_W), 1'b0, 1'b1, 7);
    set_stimulus(12, 1'b0, 6);
    tag_count = 16;
    new_rate = 60;
    run_random(length);
    inj_arm = 1'b0;
    ticks(20);
    scrub_full_pass(1, 1'b0);
    check(inj_made - made >= 20, $sformatf("only %0d repeated injections", inj_made - made));
    $display("INFO %0d injections, %0d corrected and %0d uncorrectable entries reported", inj_made,
             corr_counted, uncorr_counted);
  endtask

  task automatic set_stimulus(input int sets, input bit one_bank, input int cores);
    set_pool.delete();
    core_pool.delete();
    for (int i = 0; i < sets; i++) begin
      int s;
      s = one_bank ? int'(($urandom % (SF_SETS / 4)) * 4) : int'($urandom % SF_SETS);
      set_pool.push_back(s);
    end
    for (int i = 0; i < cores; i++) core_pool.push_back(int'($urandom % 32));
  endtask

  task automatic report_rows(input bit require_all);
    string missing;
    missing = "";
    for (int r = 0; r < ROWS; r++) begin
      $display("INFO row %-28s %0d", row_name[r], row_count[r]);
      if (require_all && row_count[r] == 0) missing = {missing, " [", row_name[r], "]"};
    end
    if (require_all) check(missing == "", {"rows never exercised:", missing});
  endtask

  task automatic test_random(input int length);
    reset_and_init(1'b0);
    set_stimulus(8, 1'b0, 6);
    set_pool[1] = set_pool[0] ^ 4;
    tag_count = 18;
    new_rate = 60;
    run_random(length);
    set_stimulus(3, 1'b0, 3);
    tag_count = 15;
    new_rate  = 80;
    run_random(length / 2);
    report_rows(1'b1);
  endtask

  task automatic test_wqueue(input int length);
    reset_and_init(1'b0);
    set_stimulus(6, 1'b1, 5);
    tag_count = 10;
    new_rate = 100;
    release_max = 6;
    run_random(length);
    set_stimulus(2, 1'b1, 4);
    tag_count = 14;
    run_random(length);
    report_rows(1'b0);
  endtask

  // Random push data while no row is pushed
  task automatic test_wqueue_idle_data(input int length);
    garble_on = 1'b1;
    test_wqueue(length);
    garble_on = 1'b0;
    $display("INFO %0d cycles compared with the twin, %0d differed, %0d bypass reads, %0d idle slot loads",
             twin_compares, twin_mismatches, twin_bypass_reads, idle_loads);
    check(idle_loads > 0, "no free slot loaded while no row was pushed");
    check(twin_bypass_reads > 0, "no P2 read from a queue slot");
  endtask

  task automatic test_reset(input int length);
    reset_and_init(1'b0);
    set_stimulus(6, 1'b0, 5);
    tag_count = 14;
    new_rate = 70;
    random_mode = 1'b1;
    ticks(length);
    // Reset in the middle of traffic, then the same lines again
    random_mode = 1'b0;
    reset_and_init(1'b1);
    wait_idle(200);
    run_random(length);
    report_rows(1'b0);
  endtask

  // ==========================================================================
  // Once-per-entry counting
  // ==========================================================================
  // A double injection into the row that a lookup writes
  task automatic make_uncorrectable(input int set, input int way, input int tag);
    int made;
    made = inj_made;
    arm_injection(way, 20, 1'b1, 1'b0, 1);
    lookup_any(`CVH_REQ_READ_SHARED, make_la(set, tag), 5'd9);
    wait_idle(200);
    inj_arm = 1'b0;
    ticks(4);
    check(inj_made == made + 1, $sformatf("no injection into set %0d", set));
  endtask

  task automatic find(input logic [3:0] op, input int set, input int tag, input logic [4:0] src,
                      input bit on_rep = 1'b0);
    int t;
    while (free_trk() < 0 || line_busy.exists(make_la(set, tag) >> 3)) tick();
    t = free_trk();
    lookup(t, op, make_la(set, tag), src, on_rep);
    wait_idle(200);
    ticks(4);
  endtask

  task automatic release_mark();
    int n;
    if (!mark_valid[0]) begin
      fail("release requested with no set marked");
      return;
    end
    row_set = mark_set[0];
    row_req = 1'b1;
    n = 0;
    while (row_req && n < 400) begin
      tick();
      n++;
    end
    check(!row_req, $sformatf("recovery pass of set %0d never taken", row_set));
    ticks(8);
  endtask

  task automatic scrub_until(input int set, input int finds, input int rate);
    longint start;
    scrub_rate = 16'(rate);
    scrub_en   = 1'b1;
    start      = cycle;
    while (found_by_scrub[set] < finds && cycle - start < 2 * SF_SETS * rate + 100) tick();
    scrub_en = 1'b0;
    ticks(4 * rate + 12);
    check(found_by_scrub[set] >= finds, $sformatf(
          "scrubber found set %0d %0d times, expected %0d", set, found_by_scrub[set], finds));
  endtask

  function automatic void expect_reported(input int corr, input int uncorr, input string when);
    check(corr_reported == corr, $sformatf(
          "%s: %0d corrected entries reported, expected %0d", when, corr_reported, corr));
    check(uncorr_reported == uncorr, $sformatf(
          "%s: %0d uncorrectable entries reported, expected %0d", when, uncorr_reported, uncorr));
  endfunction

  // Two lookups and a scrub read find one entry before its release
  task automatic test_count_once();
    int set;
    reset_and_init(1'b0);
    seq_on = 1'b1;
    release_max = 2;
    set = 37;
    make_uncorrectable(set, 6, 1);

    find(`CVH_REQ_READ_SHARED, set, 2, 5'd3);
    expect_reported(0, 1, "first lookup");
    check(marked(set), $sformatf("set %0d not marked by its first report", set));

    find(`CVH_REQ_READ_UNIQUE, set, 3, 5'd4);
    expect_reported(0, 1, "second lookup of the marked set");
    scrub_until(set, 1, 1);
    expect_reported(0, 1, "scrub read of the marked set");
    check(found_by_pass[set] == 2, $sformatf("set %0d found by %0d lookups, expected 2", set,
                                             found_by_pass[set]));

    // The released row is empty and clean
    release_mark();
    check(!marked(set) && releases == 1, $sformatf("set %0d still marked after its release", set));
    find(`CVH_REQ_READ_SHARED, set, 1, 5'd5);
    expect_reported(0, 1, "lookup after the release");
    $display("INFO set %0d found by %0d lookups and %0d scrub reads, %0d uncorrectable entries reported",
             set, found_by_pass[set], found_by_scrub[set], uncorr_reported);
  endtask

  // Sets found while both marks are in use
  task automatic test_count_slots_full();
    int sets[4] = '{40, 81, 122, 163};
    int refused_reads;
    int finds;
    reset_and_init(1'b0);
    seq_on = 1'b1;
    release_max = 2;
    for (int k = 0; k < 4; k++) make_uncorrectable(sets[k], 3 + k, 1);

    // Two sets take both marks, the lookup of the third is refused
    find(`CVH_REQ_READ_SHARED, sets[0], 2, 5'd10);
    expect_reported(0, 1, "first set found");
    find(`CVH_REQ_READ_SHARED, sets[1], 2, 5'd11);
    expect_reported(0, 2, "second set found");
    find(`CVH_REQ_READ_SHARED, sets[2], 2, 5'd12);
    check(marked(sets[0]) && marked(sets[1]) && !marked(sets[2]) && drops == 1, $sformatf(
          "marks %0d:%0d %0d:%0d and %0d drops after three sets were found", mark_valid[0],
          mark_set[0], mark_valid[1], mark_set[1], drops));
    expect_reported(0, 2, "third set refused by its lookup");

    // Scrub reads from set 0 with both marks in use. The marked sets are
    // reread, and a refused set is read again at the next read, so the
    // scrubber stays on the third set and never reaches the fourth.
    scrub_until(sets[2], 3, 2);
    check(found_by_scrub[sets[0]] == 1 && found_by_scrub[sets[1]] == 1 &&
          found_by_scrub[sets[3]] == 0, $sformatf(
          "scrub reads of sets %0d %0d %0d: %0d %0d %0d, expected 1 1 0", sets[0], sets[1],
          sets[3], found_by_scrub[sets[0]], found_by_scrub[sets[1]], found_by_scrub[sets[3]]));
    refused_reads = 1 + found_by_scrub[sets[2]];
    check(drops == refused_reads && mark_set[0] == sets[0] && mark_set[1] == sets[1], $sformatf(
          "%0d drops, expected %0d, marks %0d %0d", drops, refused_reads, mark_set[0],
          mark_set[1]));
    expect_reported(0, 2, "scrub reads with both marks in use");

    // A release frees a mark, and the parked lookup marks the third set
    release_mark();
    find(`CVH_REQ_READ_SHARED, sets[2], 2, 5'd12, 1'b1);
    check(marked(sets[2]), $sformatf("set %0d not marked when found again", sets[2]));
    expect_reported(0, 3, "third set marked by its lookup after a release");

    // Scrub reads are refused on the fourth set while the second and third
    // hold the marks
    finds = found_by_scrub[sets[3]];
    scrub_until(sets[3], finds + 2, 2);
    refused_reads += found_by_scrub[sets[3]] - finds;
    check(drops == refused_reads && !marked(sets[3]), $sformatf(
          "set %0d found by the scrubber with %0d drops, expected %0d", sets[3], drops,
          refused_reads));
    expect_reported(0, 3, "fourth set refused by scrub reads");

    // After the next release a scrub read marks the fourth set and counts it
    release_mark();
    scrub_until(sets[3], found_by_scrub[sets[3]] + 1, 2);
    check(marked(sets[3]) && drops == refused_reads, $sformatf(
          "set %0d not marked after a mark was freed, %0d drops", sets[3], drops));
    expect_reported(0, 4, "fourth set marked by a scrub read after a release");

    // Rereads of both marked sets before their release
    finds = found_by_scrub[sets[2]];
    scrub_until(sets[3], found_by_scrub[sets[3]] + 1, 2);
    check(found_by_scrub[sets[2]] > finds, $sformatf("set %0d not reread by the scrubber",
                                                      sets[2]));
    find(`CVH_REQ_READ_UNIQUE, sets[2], 3, 5'd13);
    find(`CVH_REQ_READ_UNIQUE, sets[3], 3, 5'd13);
    expect_reported(0, 4, "marked sets read again before their release");

    release_mark();
    release_mark();
    check(!mark_valid[0] && !mark_valid[1] && releases == 4, $sformatf(
          "%0d releases, marks %0d %0d at the end", releases, mark_valid[0], mark_valid[1]));
    for (int k = 0; k < 4; k++) find(`CVH_REQ_READ_UNIQUE, sets[k], 5, 5'd14);

    // Totals
    expect_reported(0, 4, "lookups after the releases");
    for (int k = 0; k < 4; k++)
      check(uncorr_by_set[sets[k]] == 1, $sformatf(
            "set %0d counted %0d times", sets[k], uncorr_by_set[sets[k]]));
    check(drops == refused_reads, $sformatf("%0d drops, expected %0d", drops, refused_reads));
    $display("INFO %0d drops, %0d releases, %0d uncorrectable entries reported for 4 entries", drops,
             releases, uncorr_reported);
  endtask

  // A corrected entry in a row that also holds an uncorrectable one
  task automatic test_count_corrected_row();
    int set;
    reset_and_init(1'b0);
    seq_on = 1'b1;
    release_max = 2;
    set = 90;
    make_uncorrectable(set, 8, 1);
    upset(set / 4, 2 * CODE_W + 5);

    find(`CVH_REQ_READ_SHARED, set, 2, 5'd6);
    expect_reported(1, 1, "first lookup");
    find(`CVH_REQ_READ_UNIQUE, set, 3, 5'd7);
    expect_reported(1, 1, "second lookup of the marked set");

    // A full scrub pass corrects the three other sets of the RAM row
    scrub_full_pass(1, 1'b0);
    check(found_by_scrub[set] == 1, $sformatf("set %0d found by %0d scrub reads, expected 1", set,
                                              found_by_scrub[set]));
    expect_reported(4, 1, "scrub pass over the row");

    release_mark();
    find(`CVH_REQ_READ_SHARED, set, 2, 5'd8);
    expect_reported(4, 1, "lookup after the release");
    check(masks_clear(1'b0), "flipped bits left after the release");
  endtask

  initial begin
    int length;
    rst_n = 1'b0;
    new_valid = 1'b0;
    rep_valid = 1'b0;
    bw_ways = '0;
    fg_ready = 1'b0;
    new_trk = '0;
    new_opcode = '0;
    new_la = '0;
    new_src = '0;
    rep_trk = '0;
    rep_opcode = '0;
    rep_la = '0;
    rep_src = '0;
    scrub_en = 1'b0;
    scrub_rate = 16'd0;
    rcv_park_valid = '0;
    rcv_park_set = '0;
    rcv_row_req = 1'b0;
    rcv_row_set = '0;
    sequencer_clear();
    inj_arm = 1'b0;
    inj_double = 1'b0;
    inj_repeat = 1'b0;
    inj_interval = 16'd1;
    inj_bit = '0;
    inj_word = '0;
    code_positions();
    for (int r = 0; r < ROWS; r++) row_count[r] = 0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "sf_random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("length=%d", length)) length = 3000;
    void'($urandom(seed));
    model_clear();
    trackers_clear();

    case (test_name)
      "sf_init": test_init();
      "sf_interlock": test_interlock();
      "sf_ecc": test_ecc();
      "sf_random": test_random(length);
      "sf_wqueue": test_wqueue(length);
      "sf_wqueue_idle_data": test_wqueue_idle_data(length);
      "sf_reset": test_reset(length);
      "sf_scrub": test_scrub(length);
      "sf_scrub_start": test_scrub_start();
      "sf_inject": test_inject(length);
      "sf_count_once": test_count_once();
      "sf_count_slots_full": test_count_slots_full();
      "sf_count_corrected_row": test_count_corrected_row();
      default: fail({"unknown test ", test_name});
    endcase

    $display("INFO %0d passes checked, %0d checks", passes_done, checks);
    $display("INFO SnpUniqueFwd to one holder: %0d as res_fwd, %0d as res_snp", one_holder_as_fwd,
             one_holder_as_snoop);
    if (errors == 0 && checks > 0) $display("PASS %s seed=%0d", test_name, seed);
    else $display("FAIL %s seed=%0d errors=%0d", test_name, seed, errors);
    $finish;
  end

  // Cycle watchdog
  initial begin
    int limit;
    if (!$value$plusargs("max_cycles=%d", limit)) limit = 200000;
    forever begin
      @(posedge clk);
      if (cycle > limit) begin
        $display("FAIL %s seed=%0d watchdog at cycle %0d", test_name, seed, cycle);
        $finish;
      end
    end
  end

endmodule
