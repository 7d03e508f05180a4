// ============================================================================
// tb_sf.sv
// Unit testbench of the snoop-filter pipeline
// ============================================================================
`include "cvh_defs.vh"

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
  wire                      err_corr_valid;
  wire                      err_uncorr_valid;
  wire  [        SET_W-1:0] err_set;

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
      .bw_ways         (bw_ways),
      .rc_query_line   (),
      .rc_query_hit    (1'b0),
      .rc_query_vic    ('0),
      .rc_entry_ok     (1'b0),
      .recall_take     (),
      .res_valid       (res_valid),
      .res_trk         (res_trk),
      .res_wait_way    (res_wait_way),
      .res_wait_free   (res_wait_free),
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
      .err_corr_valid  (err_corr_valid),
      .err_uncorr_valid(err_uncorr_valid),
      .err_set         (err_set),
      // Set recovery is driven at the top level only
      .rcv_park_valid  (2'b00),
      .rcv_park_set    ('0),
      .res_wait_park   (),
      .rcv_row_req     (1'b0),
      .rcv_row_set     ('0),
      .rcv_row_done    (),
      .bw_trk          (),
      .bw_full         (1'b0)
  );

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

  function automatic void model_clear();
    for (int s = 0; s < SF_SETS; s++) begin
      dead_set[s] = 1'b0;
      for (int w = 0; w < WAYS; w++) begin
        model_state[s][w] = `CVH_SF_I;
        model_tag[s][w]   = '0;
        model_pres[s][w]  = '0;
        model_fwd[s][w]   = '0;
      end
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

  // Expected error pulses per set
  int corr_expect[SF_SETS];
  int uncorr_expect[SF_SETS];
  int corr_seen = 0;
  int uncorr_seen = 0;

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
      corr_expect[s] = 0;
      uncorr_expect[s] = 0;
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
  // Monitor: runs once per cycle on the values of that cycle
  // ==========================================================================
  function automatic void monitor();
    bit new_fire;
    bit rep_fire;
    int p4;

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

    if (p4 >= 0) begin
      passes[p4].e = predict(passes[p4].op, passes[p4].la, passes[p4].src, passes[p4].busy);
      passes[p4].predicted = 1'b1;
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

    // Error pulses
    if (err_corr_valid) begin
      corr_seen++;
      if (corr_expect[err_set] > 0) corr_expect[err_set]--;
      else fail($sformatf("corrected error reported for set %0d", err_set));
    end
    if (err_uncorr_valid) begin
      uncorr_seen++;
      if (uncorr_expect[err_set] > 0) uncorr_expect[err_set]--;
      else fail($sformatf("uncorrectable error reported for set %0d", err_set));
    end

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

  task automatic test_ecc();
    int row;
    int sets[4];
    int bit_index;
    int src_next;
    reset_and_init(1'b0);
    release_max = 2;
    row = 5 % (SF_SETS / 4);
    for (int b = 0; b < 4; b++) sets[b] = row * 4 + b;

    // Three lines in every set of the row
    for (int b = 0; b < 4; b++)
      for (int k = 0; k < 3; k++) lookup_any(`CVH_REQ_READ_SHARED, make_la(sets[b], 10 + k), 5'd1);
    wait_idle(200);
    src_next = 2;

    // Single-bit upsets: each pass must correct and write back the row, so a
    // second upset in the same entry is again a single-bit error
    for (int round = 0; round < 8; round++) begin
      ticks(40);
      if (round % 2 == 0) begin
        bit_index = int'($urandom % ROW_W);
        if (bit_index % CODE_W == CODE_W - 1) bit_index = bit_index - 1;
      end else begin
        bit_index = bit_index + 1;
      end
      upset_row   = row;
      upset_bit   = bit_index;
      upset_valid = 1'b1;
      tick();
      upset_valid = 1'b0;
      for (int b = 0; b < 4; b++) corr_expect[sets[b]]++;
      for (int b = 0; b < 4; b++)
      lookup_any(`CVH_REQ_READ_SHARED, make_la(sets[b], 10 + (round % 3)), 5'(src_next));
      src_next = (src_next + 1) % 32;
      wait_idle(200);
      ticks(8);
      for (int b = 0; b < 4; b++)
      check(corr_expect[sets[b]] == 0, $sformatf(
            "round %0d: no corrected error reported for set %0d, row bit %0d",
            round,
            sets[b],
            bit_index
            ));
    end

    // Two upsets in one entry
    ticks(40);
    bit_index = int'($urandom % ROW_W);
    if (bit_index % CODE_W == CODE_W - 1) bit_index = bit_index - 1;
    upset_row   = row;
    upset_bit   = bit_index;
    upset_valid = 1'b1;
    tick();
    upset_bit = bit_index + 1;
    tick();
    upset_valid = 1'b0;
    for (int b = 0; b < 4; b++) begin
      uncorr_expect[sets[b]]++;
      dead_set[sets[b]] = 1'b1;
    end
    for (int b = 0; b < 4; b++) lookup_any(`CVH_REQ_EVICT, make_la(sets[b], 10), 5'd30);
    wait_idle(200);
    ticks(8);
    for (int b = 0; b < 4; b++)
      check(uncorr_expect[sets[b]] == 0, $sformatf(
            "no uncorrectable error reported for set %0d, row bits %0d and %0d",
            sets[b],
            bit_index,
            bit_index + 1
            ));
    $display("INFO %0d corrected and %0d uncorrectable reports", corr_seen, uncorr_seen);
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
      "sf_reset": test_reset(length);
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
