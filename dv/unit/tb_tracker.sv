// ============================================================================
// tb_tracker.sv
// Unit testbench of the transaction tracker
// ============================================================================
`include "cvh_defs.vh"

module tb_tracker;

  localparam TRACKERS = 64;
  localparam VICTIMS = 64;
  localparam VIC_W = $clog2(VICTIMS);
  localparam LINE_BUFS = 64;
  localparam SF_SETS = 256;
  localparam SET_W = $clog2(SF_SETS);
  localparam WAYS = 12;
  // Ticks of 8 cycles, limit 75 ticks
  localparam TIMEOUT = 600;
  localparam TICK_LOG2 = 3;
  localparam LOOKUP_DELAY = 5;

  // ==========================================================================
  // Design under test
  // ==========================================================================
  logic                                 clk = 1'b0;
  logic                                 rst_n;
  logic                                 alloc_valid;
  logic [               `CVH_TRK_W-1:0] alloc_trk;
  logic [             `CVH_CLASS_W-1:0] alloc_class;
  logic [            `CVH_REQ_OP_W-1:0] alloc_opcode;
  logic [                `CVH_LA_W-1:0] alloc_la;
  logic [              `CVH_CORE_W-1:0] alloc_src;
  logic [               `CVH_TXN_W-1:0] alloc_txn;
  wire  [                 TRACKERS-1:0] trk_free;
  wire                                  rel_valid;
  wire  [               `CVH_TRK_W-1:0] rel_trk;
  wire  [             `CVH_CLASS_W-1:0] rel_class;
  wire                                  new_valid;
  logic                                 new_ready;
  wire  [               `CVH_TRK_W-1:0] new_trk;
  wire  [            `CVH_REQ_OP_W-1:0] new_opcode;
  wire  [                `CVH_LA_W-1:0] new_la;
  wire  [              `CVH_CORE_W-1:0] new_src;
  wire                                  rep_valid;
  logic                                 rep_ready;
  wire  [               `CVH_TRK_W-1:0] rep_trk;
  wire  [            `CVH_REQ_OP_W-1:0] rep_opcode;
  wire  [                `CVH_LA_W-1:0] rep_la;
  wire  [              `CVH_CORE_W-1:0] rep_src;
  logic [                    SET_W-1:0] bw_set;
  wire  [                     WAYS-1:0] bw_ways;
  logic                                 res_valid;
  logic [               `CVH_TRK_W-1:0] res_trk;
  logic                                 res_wait_way;
  logic                                 res_hold_way;
  logic [                    SET_W-1:0] res_set;
  logic [                          3:0] res_way;
  logic                                 res_snp_valid;
  logic [            `CVH_SNP_OP_W-1:0] res_snp_op;
  logic [               `CVH_CORES-1:0] res_snp_targets;
  logic                                 res_fwd_valid;
  logic [              `CVH_CORE_W-1:0] res_fwd_core;
  logic [                          1:0] res_grant;
  logic                                 res_rd_now;
  logic                                 res_rd_nofwd;
  logic [                          1:0] res_reply;
  logic [            `CVH_GSTATE_W-1:0] res_gstate;
  logic                                 res_dirty;
  logic                                 res_need_ack;
  wire  [       TRACKERS*`CVH_LA_W-1:0] trk_la;
  wire  [     TRACKERS*`CVH_CORE_W-1:0] trk_src;
  wire  [      TRACKERS*`CVH_TXN_W-1:0] trk_txn;
  wire  [                 TRACKERS-1:0] trk_dirty;
  wire  [                 TRACKERS-1:0] trk_snp_req;
  wire  [   TRACKERS*`CVH_SNP_OP_W-1:0] trk_snp_op;
  wire  [      TRACKERS*`CVH_CORES-1:0] trk_snp_targets;
  wire  [                 TRACKERS-1:0] trk_rd_req;
  wire  [                 TRACKERS-1:0] trk_msg_req;
  wire  [  TRACKERS*`CVH_MRSP_OP_W-1:0] trk_msg_op;
  logic                                 snp_sent_valid;
  logic [               `CVH_TRK_W-1:0] snp_sent_trk;
  logic [           `CVH_RSP_SLOTS-1:0] rsp_valid;
  logic [           `CVH_RSP_SLOTS-1:0] rsp_fwded;
  logic [           `CVH_RSP_SLOTS-1:0] ack_valid;
  logic [`CVH_RSP_SLOTS*`CVH_TRK_W-1:0] rsp_trk;
  logic [`CVH_RSP_SLOTS*`CVH_CORE_W-1:0] rsp_src;
  logic                                 drsp_valid;
  logic [               `CVH_TRK_W-1:0] drsp_trk;
  logic [              `CVH_CORE_W-1:0] drsp_src;
  logic                                 rd_issue_valid;
  logic [               `CVH_TRK_W-1:0] rd_issue_trk;
  logic                                 rd_done_valid;
  logic [               `CVH_TRK_W-1:0] rd_done_trk;
  logic                                 msg_sent_valid;
  logic [               `CVH_TRK_W-1:0] msg_sent_trk;
  logic                                 wdata_done_valid;
  logic [               `CVH_TRK_W-1:0] wdata_done_trk;
  logic                                 fg_sent_valid;
  logic [               `CVH_TRK_W-1:0] fg_sent_trk;
  wire                                  timeout_valid;
  wire  [              `CVH_HTID_W-1:0] timeout_htid;
  wire  [                          5:0] timeout_wait;
  wire                                  proto_err_valid;
  wire  [                 TRACKERS-1:0] trk_acking;
  logic [       TRACKERS*`CVH_LB_W-1:0] trk_buf;
  wire                                  det_valid;
  wire  [               `CVH_TRK_W-1:0] det_trk;
  wire  [              `CVH_CORE_W-1:0] det_src;
  wire  [               `CVH_TXN_W-1:0] det_txn;
  wire  [            `CVH_GSTATE_W-1:0] det_gstate;
  wire                                  det_need_ack;
  wire                                  det_hold;
  wire  [                    SET_W-1:0] det_set;
  wire  [                          3:0] det_way;
  logic [                LINE_BUFS-1:0] lb_held;
  logic [              LINE_BUFS*6-1:0] lb_wait_flags;
  logic                                 lb_line_hit;
  logic [                `CVH_LB_W-1:0] lb_line_idx;
  logic [                     WAYS-1:0] lb_bw_ways;
  logic                                 lb_set_held;
  logic                                 lb_free_hold;
  logic [                    SET_W-1:0] lb_free_set;
  logic                                 rc_alloc_hit;
  logic [                    VIC_W-1:0] rc_alloc_vic;
  logic [                  VICTIMS-1:0] vic_recalling;
  logic                                 rc_entry_ok;
  logic                                 res_wait_free;
  logic                                 res_wait_recall;
  logic [                    VIC_W-1:0] res_wait_vic;

  always #5 clk = ~clk;

  cvh_tracker #(
      .TRACKERS      (TRACKERS),
      .SF_SETS       (SF_SETS),
      .TIMEOUT_TICK_LOG2(TICK_LOG2),
      .LINE_BUFS     (LINE_BUFS)
  ) dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .alloc_valid     (alloc_valid),
      .alloc_trk       (alloc_trk),
      .alloc_class     (alloc_class),
      .alloc_opcode    (alloc_opcode),
      .alloc_la        (alloc_la),
      .alloc_src       (alloc_src),
      .alloc_txn       (alloc_txn),
      .rc_alloc_hit    (rc_alloc_hit),
      .rc_alloc_vic    (rc_alloc_vic),
      .vic_recalling   (vic_recalling),
      .rc_entry_ok     (rc_entry_ok),
      .trk_free        (trk_free),
      .rel_valid       (rel_valid),
      .rel_trk         (rel_trk),
      .rel_class       (rel_class),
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
      .res_valid       (res_valid),
      .res_trk         (res_trk),
      .res_wait_way    (res_wait_way),
      .res_wait_free   (res_wait_free),
      .res_wait_recall (res_wait_recall),
      .res_wait_vic    (res_wait_vic),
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
      .trk_la          (trk_la),
      .trk_src         (trk_src),
      .trk_txn         (trk_txn),
      .trk_dirty       (trk_dirty),
      .trk_snp_req     (trk_snp_req),
      .trk_snp_op      (trk_snp_op),
      .trk_snp_targets (trk_snp_targets),
      .trk_rd_req      (trk_rd_req),
      .trk_msg_req     (trk_msg_req),
      .trk_msg_op      (trk_msg_op),
      .trk_acking      (trk_acking),
      .snp_sent_valid  (snp_sent_valid),
      .snp_sent_trk    (snp_sent_trk),
      .rsp_valid       (rsp_valid),
      .rsp_fwded       (rsp_fwded),
      .ack_valid       (ack_valid),
      .rsp_trk         (rsp_trk),
      .rsp_src         (rsp_src),
      .drsp_valid      (drsp_valid),
      .drsp_trk        (drsp_trk),
      .drsp_src        (drsp_src),
      .dfirst_valid    (1'b0),
      .dfirst_trk      ('0),
      .dfirst_src      ('0),
      .dfirst_taken    (),
      .rd_issue_valid  (rd_issue_valid),
      .rd_issue_trk    (rd_issue_trk),
      .rd_done_valid   (rd_done_valid),
      .rd_done_trk     (rd_done_trk),
      .msg_sent_valid  (msg_sent_valid),
      .msg_sent_trk    (msg_sent_trk),
      .wdata_done_valid(wdata_done_valid),
      .wdata_done_trk  (wdata_done_trk),
      .fg_sent_valid   (fg_sent_valid),
      .fg_sent_trk     (fg_sent_trk),
      .trk_home        ('0),
      .trk_home_hold   ('0),
      .trk_rsp_done    (),
      .timeout_en      (1'b1),
      .timeout_limit   (16'(TIMEOUT >> TICK_LOG2)),
      .timeout_valid   (timeout_valid),
      .timeout_htid    (timeout_htid),
      .timeout_wait    (timeout_wait),
      .proto_err_valid (proto_err_valid),
      .proto_err_count (),
      .proto_err_code  (),
      .proto_err_htid  (),
      .proto_err_data  (),
      // Every request acts as a reservation holder, so a full set waits for
      // a way. Retry and set recovery are driven at the top level only.
      .res_wait_park   (1'b0),
      .rcv_wake        (1'b0),
      .trk_looked      (),
      .acking_valid    (),
      .acking_la       (),
      .trk_buf         (trk_buf),
      .det_valid       (det_valid),
      .det_trk         (det_trk),
      .det_src         (det_src),
      .det_txn         (det_txn),
      .det_gstate      (det_gstate),
      .det_need_ack    (det_need_ack),
      .det_hold        (det_hold),
      .det_set         (det_set),
      .det_way         (det_way),
      .lb_held         (lb_held),
      .lb_wait_flags   (lb_wait_flags),
      .lb_line_hit     (lb_line_hit),
      .lb_line_idx     (lb_line_idx),
      .lb_bw_ways      (lb_bw_ways),
      .lb_set_held     (lb_set_held),
      .lb_free_hold    (lb_free_hold),
      .lb_free_set     (lb_free_set),
      .alloc_resv      (1'b1),
      .bw_trk          ('0),
      .bw_full         (),
      .rty_room        (1'b1),
      .rel_retry       (),
      .rel_src         (),
      .rel_txn         ()
  );

  // ==========================================================================
  // Bookkeeping
  // ==========================================================================
  string test_name;
  int seed;
  longint cycle = 0;
  int errors = 0;
  int checks = 0;

  function automatic void fail(input string text);
    errors++;
    if (errors <= 12) $display("ERROR cycle %0d: %s", cycle, text);
  endfunction

  function automatic void check(input bit ok, input string text);
    checks++;
    if (!ok) fail(text);
  endfunction

  // ==========================================================================
  // Reference tracker: one record per entry
  // ==========================================================================
  typedef struct {
    bit live;
    longint born;
    logic [1:0] cls;
    logic [3:0] op;
    logic [41:0] la;
    logic [4:0] src;
    logic [7:0] txn;
    // lookup
    bit in_pipe;
    bit has_result;
    bit waiting;
    int wait_set;
    int wait_kind;
    int wait_vic;
    bit woken;
    longint eligible_since;
    longint woken_at;
    // result
    bit hold;
    int set;
    int way;
    bit snp1_want;
    logic [2:0] snp1_op;
    logic [31:0] snp1_targets;
    bit snp1_sent;
    bit snp2_want;
    logic [4:0] snp2_core;
    bit snp2_sent;
    int outstanding;
    bit fwded;
    bit rd_now;
    bit rd_nofwd;
    bit rd_issued;
    bit rd_done;
    bit handed;
    int buf_idx;
    logic [1:0] grant;
    bit grant_sent;
    bit fg_sent;
    logic [1:0] reply;
    bit reply_sent;
    bit wdata_go_sent;
    bit wdata_done;
    logic [1:0] gstate;
    bit dirty;
    bit need_ack;
    bit ack_seen;
    bit timed_out;
    bit fresh;
    bit chained;
    longint releasable_since;
    int combo;
    // service the testbench has scheduled
    bit busy_snp;
    bit busy_rd;
    bit busy_msg;
    bit ack_planned;
    bit wdata_planned;
    int fwd_answers;
  } entry_t;

  entry_t ent[TRACKERS];

  // Released entries that still wait for CompAck keep their line and way.
  // In a line chain such an entry stands as ACK_TOKEN plus its tracker.
  localparam ACKS = 16;
  localparam ACK_TOKEN = 1000;
  typedef struct {
    bit on;
    logic [41:0] la;
    bit hold;
    int set;
    int way;
    longint freed;
  } ackrec_t;
  ackrec_t ackrec[TRACKERS];

  // Line buffers that finish the transaction of a released tracker. They
  // stand in a line chain as LB_TOKEN plus the buffer, and the testbench
  // plays the read unit, the CompData sender and the CompAck for them.
  localparam LB_TOKEN = 2000;
  typedef struct {
    bit on;
    bit owned;
    logic [41:0] la;
    bit hold;
    int set;
    int way;
    bit need_ack;
    bit done;
    bit sent;
    bit acked;
    longint ack_due;
    longint born;
    longint freed;
    bit timed_out;
  } lbrec_t;
  lbrec_t lbrec[LINE_BUFS];
  int handoffs = 0;
  int lb_timeouts = 0;
  longint free_hold_at = -1;
  int ack_releases = 0;
  int acking_blocked = 0;
  bit released_now;
  logic [41:0] released_la;
  longint free_since[TRACKERS];
  int line_chain[logic [41:0]][$];

  // Result combinations, after the transaction table
  localparam C_RS_MEM = 0;
  localparam C_RS_FWD = 1;
  localparam C_RS_SELF = 2;
  localparam C_RU_GRANT_LOADED = 3;
  localparam C_RU_GRANT_LATER = 4;
  localparam C_RU_ONE = 5;
  localparam C_RU_MANY = 6;
  localparam C_MU_UPGRADE = 7;
  localparam C_MU_ALONE = 8;
  localparam C_WB = 9;
  localparam C_COMP = 10;
  localparam C_WAIT = 11;
  localparam COMBOS = 12;
  // Victim waits, given only by the directed cases
  localparam C_WAIT_RECALL = 12;
  localparam C_WAIT_FREE = 13;
  localparam ALL_COMBOS = 14;
  string combo_name[COMBOS] = '{
      "ReadShared from memory",
      "ReadShared forwarded or memory",
      "ReadShared O from memory",
      "Grant loaded by P4",
      "Grant left to the tracker",
      "SnpUniqueFwd to one holder",
      "SnpInvalidate then SnpUniqueFwd",
      "CompUpgrade after SnpInvalidate",
      "CompUpgrade with no snoop",
      "WriteDataGo then Comp",
      "Comp",
      "wait for a way"
  };
  int combo_count[ALL_COMBOS];

  // Kinds of wait, and the victim entries the directed cases hold
  localparam W_WAY = 0;
  localparam W_RECALL = 1;
  localparam W_FREE = 2;
  int recall_vic = 0;
  longint recall_end_at = -1;
  longint free_at = -1;

  // Coverage of events the unit must take in one cycle
  int two_slots_one_entry = 0;
  int three_updates_one_entry = 0;
  int ack_before_response = 0;
  int chained_lookups = 0;
  int replays = 0;
  int timeouts_seen = 0;
  int strays_sent = 0;
  int forwarded = 0;
  int fast_grants = 0;
  int fast_same_cycle = 0;
  // ==========================================================================
  // Testbench pipeline and service queues
  // ==========================================================================
  typedef struct {
    int trk;
    longint start;
    int set;
    int way;
  } pass_t;
  pass_t passes[$];

  typedef struct {
    longint due;
    int trk;
    int kind;
    int core;
  } message_t;
  localparam M_RSP = 0;
  localparam M_FWDED = 1;
  localparam M_ACK = 2;
  localparam M_DRSP = 3;
  localparam M_STRAY_RSP = 4;
  localparam M_STRAY_ACK = 5;
  message_t inbox[$];

  typedef struct {
    longint due;
    int trk;
    int buf_idx;
  } timed_t;
  timed_t rd_returns[$];
  timed_t wdata_returns[$];
  timed_t fg_returns[$];
  longint proto_expect[$];

  // Stimulus knobs
  bit in_reset = 1'b1;
  bit drain = 1'b0;
  int alloc_rate = 40;
  int live_max = 48;
  int set_pool[$];
  int tag_count = 4;
  int ready_rate = 60;
  int service_rate = 50;
  int msg_rate = 50;
  int long_rate = 3;
  int stray_rate = 0;

  // Directed cases: scripted allocations, fixed delays, chosen results
  bit directed = 1'b0;
  int fixed_delay = -1;

  typedef struct {
    longint due;
    logic [41:0] la;
    logic [3:0] op;
    int first;
    int then;
    int hold;
    longint serve_from;
    int alloc_vic;
  } order_t;
  order_t orders[$];
  int ordered[$];
  int forced[TRACKERS][$];
  int forced_hold[TRACKERS];
  longint serve_from[TRACKERS];

  typedef struct {
    int trk;
    logic [41:0] la;
    longint cycle;
    int kind;
  } event_t;
  event_t alloc_log[$];
  event_t lookup_log[$];
  event_t result_log[$];
  event_t free_log[$];
  bit alloc_fixed;
  int alloc_next_vic;
  logic [41:0] alloc_next_la;
  logic [3:0] alloc_next_op;
  localparam FREE_TRACKER = 0;
  localparam FREE_ACK = 1;
  localparam FREE_BUFFER = 2;

  // Pulses prepared for the coming cycle
  logic [`CVH_TRK_W-1:0] alloc_next_trk;
  bit alloc_next;
  bit res_next;
  bit snp_next;
  int snp_next_trk;
  bit rd_issue_next;
  int rd_issue_next_trk;
  bit rd_done_next;
  int rd_done_next_trk;
  bit msg_next;
  int msg_next_trk;
  bit wdata_next;
  int wdata_next_trk;
  bit fg_next;
  int fg_next_trk;
  bit slot_next[2];
  int slot_next_trk[2];
  int slot_next_kind[2];
  int slot_next_core[2];
  bit drsp_next;
  int drsp_next_trk;
  int drsp_next_core;
  bit new_ready_next;
  bit rep_ready_next;
  int bw_set_next;

  // Busy-way bounds for the query of the previous cycle
  logic [WAYS-1:0] bw_must;
  logic [WAYS-1:0] bw_may;
  bit bw_check;

  function automatic logic [41:0] field_la(input int t);
    return trk_la[t*`CVH_LA_W+:`CVH_LA_W];
  endfunction

  function automatic int spread(input int range);
    return (fixed_delay >= 0) ? fixed_delay : int'($urandom % range);
  endfunction

  function automatic logic [41:0] make_la(input int set, input int tag);
    logic [41:0] la;
    la = '0;
    la[3+:SET_W] = SET_W'(set);
    la[41:3+SET_W] = (42 - 3 - SET_W)'(tag);
    return la;
  endfunction

  function automatic void reset_model();
    for (int t = 0; t < TRACKERS; t++) begin
      ent[t] = '{default: 0};
      ackrec[t] = '{default: 0};
      lbrec[t] = '{default: 0};
      free_since[t] = -100;
    end
    line_chain.delete();
    for (int t = 0; t < TRACKERS; t++) begin
      forced[t].delete();
      forced_hold[t] = -1;
      serve_from[t]  = 0;
    end
    orders.delete();
    ordered.delete();
    alloc_log.delete();
    lookup_log.delete();
    result_log.delete();
    free_log.delete();
    passes.delete();
    inbox.delete();
    rd_returns.delete();
    wdata_returns.delete();
    fg_returns.delete();
    proto_expect.delete();
  endfunction

  function automatic int live_count();
    int n;
    n = 0;
    for (int t = 0; t < TRACKERS; t++) if (ent[t].live) n++;
    return n;
  endfunction

  // ==========================================================================
  // What each entry may ask for now
  // ==========================================================================
  function automatic bit responses_done(input int t);
    return (!ent[t].snp1_want || ent[t].snp1_sent) && (!ent[t].snp2_want || ent[t].snp2_sent) &&
        ent[t].outstanding == 0;
  endfunction

  function automatic bit want_snp(input int t);
    if (!ent[t].live || !ent[t].has_result) return 1'b0;
    if (ent[t].snp1_want && !ent[t].snp1_sent) return 1'b1;
    if (ent[t].snp2_want && !ent[t].snp2_sent)
      return (!ent[t].snp1_want || ent[t].snp1_sent) && ent[t].outstanding == 0;
    return 1'b0;
  endfunction

  function automatic bit want_rd(input int t);
    if (!ent[t].live || !ent[t].has_result || ent[t].rd_issued) return 1'b0;
    if (ent[t].rd_now) return 1'b1;
    return ent[t].rd_nofwd && responses_done(t) && !ent[t].fwded;
  endfunction

  // A read's line buffer sends the CompData, so the entry hands off once the
  // read is issued, its Grant, fast or deferred, has been accepted and every
  // snoop response is in
  function automatic bit handoffable(input int t);
    return ent[t].live && ent[t].has_result && !ent[t].waiting && !ent[t].handed &&
        ent[t].rd_issued && responses_done(t) && want_msg(t) < 0 && !ent[t].busy_msg &&
        (ent[t].grant != 2'd2 || ent[t].grant_sent) && (ent[t].grant != 2'd1 || ent[t].fg_sent);
  endfunction

  function automatic int lbrec_count();
    int n;
    n = 0;
    for (int b = 0; b < LINE_BUFS; b++) if (lbrec[b].on) n++;
    return n;
  endfunction

  // Message expected next: -1 for none
  function automatic int want_msg(input int t);
    if (!ent[t].live || !ent[t].has_result) return -1;
    if (ent[t].grant == 2'd2 && !ent[t].grant_sent) return `CVH_MRSP_GRANT;
    case (ent[t].reply)
      2'd1: if (!ent[t].reply_sent && responses_done(t)) return `CVH_MRSP_COMP_UPG;
      2'd2: if (!ent[t].reply_sent) return `CVH_MRSP_COMP;
      2'd3: begin
        if (!ent[t].wdata_go_sent) return `CVH_MRSP_WDATA_GO;
        if (!ent[t].reply_sent && ent[t].wdata_done) return `CVH_MRSP_COMP;
      end
      default: ;
    endcase
    return -1;
  endfunction

  function automatic int ackrec_count();
    int n;
    n = 0;
    for (int t = 0; t < TRACKERS; t++) if (ackrec[t].on) n++;
    return n;
  endfunction

  function automatic bit releasable(input int t);
    return complete(t) && (!ent[t].need_ack || ent[t].ack_seen);
  endfunction

  // Everything done but the CompAck: the entry may move to the CompAck table
  function automatic bit ack_only(input int t);
    return complete(t) && ent[t].need_ack && !ent[t].ack_seen && !ackrec[t].on;
  endfunction

  function automatic bit complete(input int t);
    bit completion;
    if (!ent[t].live || !ent[t].has_result || ent[t].waiting) return 1'b0;
    case (ent[t].reply)
      2'd0: completion = !ent[t].rd_issued;
      default: completion = ent[t].reply_sent;
    endcase
    if (ent[t].grant == 2'd2 && !ent[t].grant_sent) completion = 1'b0;
    if (ent[t].grant == 2'd1 && !ent[t].fg_sent) completion = 1'b0;
    if (ent[t].rd_issued) completion = 1'b0;
    if (ent[t].rd_now && !ent[t].rd_issued) completion = 1'b0;
    return completion && responses_done(
        t
    ) && want_rd(
        t
    ) == 1'b0;
  endfunction

  function automatic bit may_lookup(input int t);
    logic [41:0] la;
    la = ent[t].la;
    if (!ent[t].live || ent[t].in_pipe) return 1'b0;
    if (ent[t].has_result && !ent[t].waiting) return 1'b0;
    if (ent[t].waiting && !ent[t].woken) return 1'b0;
    return line_chain.exists(la) && line_chain[la].size() > 0 && line_chain[la][0] == t;
  endfunction

  function automatic logic [WAYS-1:0] holds_of(input int set, input int skip);
    logic [WAYS-1:0] v;
    v = '0;
    for (int t = 0; t < TRACKERS; t++) begin
      if (t != skip && ent[t].live && ent[t].hold && ent[t].set == set) v[ent[t].way] = 1'b1;
      if (ackrec[t].on && ackrec[t].hold && ackrec[t].set == set) v[ackrec[t].way] = 1'b1;
    end
    for (int b = 0; b < LINE_BUFS; b++)
      if (lbrec[b].on && lbrec[b].hold && lbrec[b].set == set) v[lbrec[b].way] = 1'b1;
    return v;
  endfunction

  // ==========================================================================
  // Monitor: checks the values of one cycle, then applies its events
  // ==========================================================================
  function automatic void monitor();
    bit released;
    int t;

    // Busy-way answer to the query of the previous cycle
    if (bw_check) begin
      check((bw_ways & bw_must) == bw_must && (bw_ways & ~bw_may) == 0, $sformatf(
            "bw_ways %03h, expected at least %03h and at most %03h", bw_ways, bw_must, bw_may));
    end

    // Flags against the reference, before this cycle's pulses
    check_flags();

    // Pulses driven in this cycle
    apply_pulses();

    // Timeouts
    if (timeout_valid && timeout_htid[7:6] == 2'b10) begin
      int b;
      b = int'(timeout_htid[5:0]);
      timeouts_seen++;
      lb_timeouts++;
      check(lbrec[b].on && !lbrec[b].timed_out && cycle - lbrec[b].born >= TIMEOUT - TIMEOUT / 8,
            $sformatf("timeout for line buffer %0d handed off in cycle %0d (held %0d, already %0d)",
                      b, lbrec[b].born, lbrec[b].on, lbrec[b].timed_out));
      lbrec[b].timed_out = 1'b1;
    end else if (timeout_valid) begin
      check(timeout_htid[7:6] == 2'b00, $sformatf("timeout htid %02h", timeout_htid));
      t = int'(timeout_htid[5:0]);
      timeouts_seen++;
      check(ent[t].live && !ent[t].timed_out && cycle - ent[t].born >= TIMEOUT - TIMEOUT / 8,
            $sformatf(
            "timeout for tracker %0d allocated in cycle %0d (live %0d, released in cycle %0d, already %0d)",
            t,
            ent[t].born,
            ent[t].live,
            free_since[t],
            ent[t].timed_out
            ));
      ent[t].timed_out = 1'b1;
    end
    for (int k = 0; k < TRACKERS; k++)
    if (ent[k].live && !ent[k].timed_out && cycle - ent[k].born == TIMEOUT + TIMEOUT / 8 + 8)
      fail($sformatf("no timeout for tracker %0d at age %0d", k, cycle - ent[k].born));
    // A buffer's report may wait one more visit behind a tracker's
    for (int b = 0; b < LINE_BUFS; b++)
    if (lbrec[b].on && !lbrec[b].timed_out && cycle - lbrec[b].born == TIMEOUT + TIMEOUT / 8 + 8 + LINE_BUFS)
      fail($sformatf("no timeout for line buffer %0d at age %0d", b, cycle - lbrec[b].born));

    // Hand-off, written into the line buffer table a cycle before the release
    if (det_valid) begin
      t = int'(det_trk);
      check(handoffable(t), $sformatf("tracker %0d hands off early (%s)", t, describe(t)));
      check(det_src == ent[t].src && det_txn == ent[t].txn && det_gstate == ent[t].gstate
            && det_need_ack == ent[t].need_ack && det_hold == ent[t].hold
            && (!ent[t].hold || (int'(det_set) == ent[t].set && int'(det_way) == ent[t].way)),
            $sformatf("tracker %0d hand-off fields differ", t));
      if (ent[t].live && ent[t].rd_issued) begin
        int b;
        b = ent[t].buf_idx;
        lbrec[b].on        = 1'b1;
        lbrec[b].owned     = 1'b0;
        lbrec[b].la        = ent[t].la;
        lbrec[b].hold      = ent[t].hold;
        lbrec[b].set       = ent[t].set;
        lbrec[b].way       = ent[t].way;
        lbrec[b].need_ack  = ent[t].need_ack;
        lbrec[b].done      = ent[t].rd_done;
        lbrec[b].sent      = 1'b0;
        lbrec[b].acked     = 1'b0;
        lbrec[b].born      = cycle;
        lbrec[b].timed_out = 1'b0;
        ent[t].handed      = 1'b1;
        handoffs++;
      end
    end

    // Release
    released = 1'b0;
    released_now = 1'b0;
    if (rel_valid) begin
      released_now = 1'b1;
      released_la = ent[int'(rel_trk)].la;
      t = int'(rel_trk);
      check(releasable(t) || (ack_only(t) && ackrec_count() < ACKS) || ent[t].handed, $sformatf(
            "tracker %0d released early (%s)", t, describe(t)));
      check(rel_class == ent[t].cls, $sformatf(
            "tracker %0d released with class %0d, allocated %0d", t, rel_class, ent[t].cls));
      check(!trk_free[t], $sformatf("tracker %0d free while releasing", t));
      if (ent[t].live) begin
        if (ent[t].handed) release_to_lb(t);
        else if (releasable(t)) do_release(t);
        else release_to_ack(t);
      end
      released = 1'b1;
    end
    for (int k = 0; k < TRACKERS; k++) begin
      if (releasable(k) || (ack_only(k) && ackrec_count() < ACKS) || handoffable(k)) begin
        if (ent[k].releasable_since < 0) ent[k].releasable_since = cycle;
        else if (cycle - ent[k].releasable_since > 100)
          fail($sformatf("tracker %0d releasable for 100 cycles but not released", k));
      end else begin
        ent[k].releasable_since = -1;
      end
    end

    // Protocol errors
    if (proto_err_valid) begin
      if (proto_expect.size() > 0) void'(proto_expect.pop_front());
      else fail("proto_err_valid with no stray message");
    end
    if (proto_expect.size() > 0 && proto_expect[0] < cycle) begin
      fail("no proto_err_valid for a stray message");
      void'(proto_expect.pop_front());
    end

    // Victim waits end once their entry is no longer recalling, or once an
    // entry is free, whether that happened before or after the wait result
    for (int k = 0; k < TRACKERS; k++) begin
      if (!ent[k].live || !ent[k].waiting || ent[k].woken || ent[k].wait_kind == W_WAY) continue;
      if ((ent[k].wait_kind == W_RECALL && !vic_recalling[ent[k].wait_vic]) ||
          (ent[k].wait_kind == W_FREE && rc_entry_ok)) begin
        ent[k].woken = 1'b1;
        ent[k].woken_at = cycle;
        ent[k].eligible_since = cycle + 1;
      end
    end

    // Lookups taken this cycle and results due
    take_lookups();

    // Allocation made in this cycle
    if (alloc_valid) do_alloc();

    // Free vector: live entries are never free, and released ones are free
    for (int k = 0; k < TRACKERS; k++) begin
      if (ent[k].live && ent[k].born < cycle)
        check(!trk_free[k], $sformatf("tracker %0d shown free while live", k));
      if (!ent[k].live && free_since[k] < cycle && !(alloc_valid && int'(alloc_trk) == k))
        check(trk_free[k], $sformatf("tracker %0d not shown free after release", k));
    end
  endfunction

  function automatic string describe(input int t);
    return $sformatf(
        "combo %0d reply %0d grant %0d/%0d rd %0d/%0d/%0d handed %0d snp %0d/%0d %0d/%0d out %0d ack %0d/%0d",
        ent[t].combo,
        ent[t].reply,
        ent[t].grant,
        ent[t].grant_sent,
        ent[t].rd_issued,
        ent[t].rd_done,
        ent[t].fwded,
        ent[t].handed,
        ent[t].snp1_want,
        ent[t].snp1_sent,
        ent[t].snp2_want,
        ent[t].snp2_sent,
        ent[t].outstanding,
        ent[t].need_ack,
        ent[t].ack_seen
    );
  endfunction

  function automatic void check_flags();
    for (int t = 0; t < TRACKERS; t++) begin
      int m;
      // Nothing naming the tracker while its previous transaction waits for CompAck
      if (ackrec[t].on) begin
        check(trk_acking[t], $sformatf("tracker %0d waits for CompAck but trk_acking is low", t));
        check(!trk_snp_req[t] && !trk_msg_req[t], $sformatf(
              "tracker %0d asks to send while its previous transaction waits for CompAck", t));
        if (want_snp(t) || want_msg(t) >= 0) acking_blocked++;
      end else if (trk_acking[t]) begin
        check(rel_valid && int'(rel_trk) == t, $sformatf(
              "tracker %0d shows trk_acking with no CompAck due", t));
      end
      if (ent[t].live) begin
        check(field_la(t
              ) == ent[t].la && trk_src[t*5+:5] == ent[t].src && trk_txn[t*8+:8] == ent[t].txn,
              $sformatf("tracker %0d fields differ", t));
      end
      m = want_msg(t);
      if (trk_snp_req[t]) begin
        check(want_snp(t) || ent[t].busy_snp, $sformatf(
              "tracker %0d asks for a snoop (%s)", t, describe(t)));
        if (want_snp(t)) check_snoop_fields(t);
      end
      if (trk_rd_req[t])
        check(want_rd(t) || ent[t].busy_rd, $sformatf(
              "tracker %0d asks for a read (%s)", t, describe(t)));
      if (trk_msg_req[t]) begin
        check(m >= 0 || ent[t].busy_msg, $sformatf(
              "tracker %0d asks for message %0d (%s)", t, trk_msg_op[t*3+:3], describe(t)));
        if (m >= 0 && !ent[t].busy_msg)
          check(int'(trk_msg_op[t*3+:3]) == m, $sformatf(
                "tracker %0d message %0d, expected %0d", t, trk_msg_op[t*3+:3], m));
        if (m == `CVH_MRSP_COMP_UPG)
          check(trk_dirty[t] == ent[t].dirty, $sformatf("tracker %0d trk_dirty %0d", t, trk_dirty[t]
                ));
      end
    end
  endfunction

  function automatic void check_snoop_fields(input int t);
    logic [ 2:0] op;
    logic [31:0] targets;
    if (ent[t].snp1_want && !ent[t].snp1_sent) begin
      op = ent[t].snp1_op;
      targets = ent[t].snp1_targets;
    end else begin
      op = `CVH_SNP_UNIQUE_FWD;
      targets = 32'd1 << ent[t].snp2_core;
    end
    check(trk_snp_op[t*3+:3] == op && trk_snp_targets[t*32+:32] == targets, $sformatf(
          "tracker %0d snoop op %0d targets %08h, expected op %0d targets %08h",
          t,
          trk_snp_op[t*3+:3],
          trk_snp_targets[t*32+:32],
          op,
          targets
          ));
  endfunction

  function automatic void respond(input int t, input logic [31:0] targets, input bit fwd_snoop);
    for (int c = 0; c < 32; c++) begin
      if (targets[c]) begin
        message_t msg;
        msg.trk = t;
        msg.core = c;
        msg.due = cycle + 1 + spread(24);
        if (fixed_delay < 0 && ($urandom % 20) == 0) msg.due += 200;
        if (fwd_snoop && ($urandom % 100) < 60) begin
          msg.kind = M_FWDED;
          ent[t].fwd_answers++;
          // The forwarded CompData can reach the requester, and its CompAck the
          // home, ahead of the SnpRespFwded
          if (ent[t].need_ack && !ent[t].ack_planned) begin
            message_t ack;
            ack.trk = t;
            ack.kind = M_ACK;
            ack.core = int'(ent[t].src);
            ack.due = cycle + 2 + spread(30);
            ent[t].ack_planned = 1'b1;
            inbox.push_back(ack);
          end
        end else begin
          msg.kind = (($urandom % 4) == 0) ? M_DRSP : M_RSP;
        end
        inbox.push_back(msg);
      end
    end
  endfunction

  function automatic void plan_ack(input int t);
    message_t ack;
    if (!ent[t].need_ack || ent[t].ack_planned) return;
    ack.trk  = t;
    ack.kind = M_ACK;
    ack.core = int'(ent[t].src);
    ack.due  = cycle + 1 + spread(12);
    if (($urandom % 100) < long_rate) ack.due += TIMEOUT + 100;
    ent[t].ack_planned = 1'b1;
    inbox.push_back(ack);
  endfunction

  function automatic void apply_pulses();
    int per_entry[TRACKERS];
    for (int k = 0; k < TRACKERS; k++) per_entry[k] = 0;

    if (snp_sent_valid) begin
      int t;
      t = int'(snp_sent_trk);
      ent[t].busy_snp = 1'b0;
      if (ent[t].snp1_want && !ent[t].snp1_sent) begin
        ent[t].snp1_sent = 1'b1;
        ent[t].outstanding += $countones(ent[t].snp1_targets);
        respond(t, ent[t].snp1_targets, ent[t].snp1_op == `CVH_SNP_SHARED_FWD);
      end else begin
        ent[t].snp2_sent = 1'b1;
        ent[t].outstanding += 1;
        respond(t, 32'd1 << ent[t].snp2_core, 1'b1);
      end
    end
    for (int j = 0; j < 2; j++) begin
      if (rsp_valid[j] || ack_valid[j]) begin
        int t;
        t = int'(rsp_trk[j*6+:6]);
        per_entry[t]++;
        if (slot_next_kind[j] >= M_STRAY_RSP) continue;
        if (rsp_valid[j]) begin
          ent[t].outstanding--;
          if (rsp_fwded[j]) begin
            ent[t].fwded = 1'b1;
            forwarded++;
          end
        end else if (ackrec[t].on) begin
          free_ackrec(t);
        end else begin
          ent[t].ack_seen = 1'b1;
          if (ent[t].outstanding > 0) ack_before_response++;
        end
      end
    end
    if (drsp_valid) begin
      per_entry[drsp_trk]++;
      ent[drsp_trk].outstanding--;
    end
    for (int k = 0; k < TRACKERS; k++) begin
      if (per_entry[k] >= 2) two_slots_one_entry++;
      if (per_entry[k] >= 3) three_updates_one_entry++;
    end
    if (rd_issue_valid) begin
      timed_t r;
      int b;
      b = 0;
      while (lbrec[b].on || lbrec[b].owned) b++;
      lbrec[b].owned = 1'b1;
      ent[rd_issue_trk].buf_idx = b;
      trk_buf[int'(rd_issue_trk)*`CVH_LB_W+:`CVH_LB_W] = `CVH_LB_W'(b);
      ent[rd_issue_trk].busy_rd = 1'b0;
      ent[rd_issue_trk].rd_issued = 1'b1;
      r.trk = int'(rd_issue_trk);
      r.buf_idx = b;
      r.due = cycle + 2 + spread(40);
      rd_returns.push_back(r);
    end
    if (rd_done_valid) ent[rd_done_trk].rd_done = 1'b1;
    if (msg_sent_valid) begin
      int t;
      int m;
      t = int'(msg_sent_trk);
      m = want_msg(t);
      ent[t].busy_msg = 1'b0;
      if (m == `CVH_MRSP_GRANT) begin
        ent[t].grant_sent = 1'b1;
      end else if (m == `CVH_MRSP_WDATA_GO) begin
        timed_t w;
        ent[t].wdata_go_sent = 1'b1;
        w.trk = t;
        w.due = cycle + 2 + spread(10);
        wdata_returns.push_back(w);
      end else begin
        ent[t].reply_sent = 1'b1;
        if (ent[t].reply == 2'd1) plan_ack(t);
      end
    end
    if (wdata_done_valid) ent[wdata_done_trk].wdata_done = 1'b1;
    if (fg_sent_valid) begin
      check(ent[fg_sent_trk].grant == 2'd1 && !ent[fg_sent_trk].fg_sent, $sformatf(
            "testbench sent fg_sent for tracker %0d", fg_sent_trk));
      ent[fg_sent_trk].fg_sent = 1'b1;
      fast_grants++;
    end
  endfunction

  // The CompAck table keeps the line at the head of its chain and the way
  function automatic void release_to_ack(input int t);
    logic [41:0] la;
    la = ent[t].la;
    check(line_chain[la][0] == t, $sformatf(
          "tracker %0d released ahead of an older entry of its line", t));
    line_chain[la][0] = ACK_TOKEN + t;
    ackrec[t].on = 1'b1;
    ackrec[t].la = la;
    ackrec[t].hold = ent[t].hold;
    ackrec[t].set = ent[t].set;
    ackrec[t].way = ent[t].way;
    ack_releases++;
    ent[t].live   = 1'b0;
    ent[t].hold   = 1'b0;
    free_since[t] = cycle;
  endfunction

  function automatic void free_ackrec(input int t);
    logic [41:0] la;
    la = ackrec[t].la;
    check(line_chain[la][0] == ACK_TOKEN + t, $sformatf(
          "CompAck table entry of tracker %0d is not at the head of its line", t));
    line_chain[la].delete(0);
    if (line_chain[la].size() > 0) ent[line_chain[la][0]].eligible_since = cycle + 2;
    free_log.push_back('{t, la, cycle, FREE_ACK});
    if (ackrec[t].hold) wake_set(ackrec[t].set);
    ackrec[t].on = 1'b0;
    ackrec[t].freed = cycle;
  endfunction

  // A detached buffer keeps the line at the head of its chain and the way
  function automatic void release_to_lb(input int t);
    logic [41:0] la;
    la = ent[t].la;
    check(line_chain[la][0] == t, $sformatf(
          "tracker %0d released ahead of an older entry of its line", t));
    line_chain[la][0] = LB_TOKEN + ent[t].buf_idx;
    ent[t].live   = 1'b0;
    ent[t].hold   = 1'b0;
    free_since[t] = cycle;
  endfunction

  function automatic void free_lbrec(input int b);
    logic [41:0] la;
    la = lbrec[b].la;
    check(line_chain[la][0] == LB_TOKEN + b, $sformatf(
          "line buffer %0d is not at the head of its line", b));
    line_chain[la].delete(0);
    if (line_chain[la].size() > 0) ent[line_chain[la][0]].eligible_since = cycle + 2;
    free_log.push_back('{b, la, cycle, FREE_BUFFER});
    if (lbrec[b].hold) begin
      wake_set(lbrec[b].set);
      free_hold_at = cycle;
      lb_free_set  = SET_W'(lbrec[b].set);
    end
    lbrec[b].on    = 1'b0;
    lbrec[b].freed = cycle;
  endfunction

  // The testbench's read unit, CompData sender and CompAck for detached
  // buffers: one CompData and one free per cycle
  function automatic void serve_buffers();
    bit sent_one;
    bit freed_one;
    sent_one  = 1'b0;
    freed_one = 1'b0;
    for (int b = 0; b < LINE_BUFS; b++) begin
      if (!lbrec[b].on) continue;
      if (!sent_one && lbrec[b].done && !lbrec[b].sent && ($urandom % 100) < service_rate) begin
        lbrec[b].sent    = 1'b1;
        lbrec[b].ack_due = cycle + 2 + spread(12);
        if (($urandom % 100) < long_rate) lbrec[b].ack_due += TIMEOUT + 100;
        sent_one = 1'b1;
      end else if (lbrec[b].sent && lbrec[b].need_ack && !lbrec[b].acked && lbrec[b].ack_due <= cycle) begin
        lbrec[b].acked = 1'b1;
      end else if (!freed_one && lbrec[b].sent && (lbrec[b].acked || !lbrec[b].need_ack)) begin
        free_lbrec(b);
        freed_one = 1'b1;
      end
    end
  endfunction

  // Table outputs as the read unit shows them
  function automatic void drive_buffers();
    lb_line_hit = 1'b0;
    lb_line_idx = '0;
    lb_bw_ways  = '0;
    lb_set_held = 1'b0;
    for (int b = 0; b < LINE_BUFS; b++) begin
      lb_held[b] = lbrec[b].on;
      lb_wait_flags[b*6+:6] = {lbrec[b].sent && lbrec[b].need_ack && !lbrec[b].acked, 1'b0,
                               lbrec[b].done && !lbrec[b].sent, !lbrec[b].done, 2'b00};
      if (lbrec[b].on && lbrec[b].la == alloc_la) begin
        lb_line_hit = 1'b1;
        lb_line_idx = `CVH_LB_W'(b);
      end
      if (lbrec[b].on && lbrec[b].hold && lbrec[b].set == int'(bw_set)) lb_bw_ways[lbrec[b].way] = 1'b1;
      if (lbrec[b].on && lbrec[b].hold && lbrec[b].set == int'(res_set)) lb_set_held = 1'b1;
    end
    lb_free_hold = (free_hold_at == cycle);
  endfunction

  function automatic void wake_set(input int set);
    for (int k = 0; k < TRACKERS; k++) begin
      if (ent[k].live && ent[k].waiting && !ent[k].woken && ent[k].wait_set == set) begin
        ent[k].woken = 1'b1;
        ent[k].woken_at = cycle;
        ent[k].eligible_since = cycle + 1;
      end
    end
  endfunction

  function automatic void do_release(input int t);
    logic [41:0] la;
    int set;
    la = ent[t].la;
    check(line_chain[la][0] == t, $sformatf(
          "tracker %0d released ahead of an older entry of its line", t));
    foreach (line_chain[la][i]) begin
      if (line_chain[la][i] == t) begin
        line_chain[la].delete(i);
        break;
      end
    end
    if (line_chain[la].size() > 0) ent[line_chain[la][0]].eligible_since = cycle + 1;
    free_log.push_back('{t, la, cycle, FREE_TRACKER});
    // Wake entries waiting for a way of this set
    if (ent[t].hold) begin
      set = ent[t].set;
      for (int k = 0; k < TRACKERS; k++) begin
        if (ent[k].live && ent[k].waiting && !ent[k].woken && ent[k].wait_set == set) begin
          ent[k].woken = 1'b1;
          ent[k].woken_at = cycle;
          ent[k].eligible_since = cycle + 1;
        end
      end
    end
    ent[t].live   = 1'b0;
    ent[t].hold   = 1'b0;
    free_since[t] = cycle;
  endfunction

  function automatic void take_lookups();
    int t;
    bit from_new;

    // Candidate checks
    if (new_valid) begin
      t = int'(new_trk);
      check(
          ent[t].live && ent[t].born == cycle - 1 && may_lookup(t), $sformatf(
          "new candidate %0d not allocated in the previous cycle or not at the head of its line", t
          ));
      check(new_la == ent[t].la && new_opcode == ent[t].op && new_src == ent[t].src, $sformatf(
            "new candidate %0d fields differ", t));
    end
    if (rep_valid) begin
      t = int'(rep_trk);
      check(may_lookup(t), $sformatf(
            "replay candidate %0d may not be looked up (%s)", t, describe(t)));
      check(rep_la == ent[t].la && rep_opcode == ent[t].op && rep_src == ent[t].src, $sformatf(
            "replay candidate %0d fields differ", t));
    end

    // Allocation without an older entry of the line must be offered at once
    for (int k = 0; k < TRACKERS; k++) begin
      if (ent[k].live && ent[k].born == cycle - 1 && ent[k].fresh)
        check(new_valid && int'(new_trk) == k, $sformatf(
              "tracker %0d allocated with no hazard but not offered as new", k));
      if (may_lookup(k) && ent[k].eligible_since >= 0 && cycle - ent[k].eligible_since > 400)
        fail($sformatf("tracker %0d waiting 400 cycles for its lookup (%s)", k, describe(k)));
    end

    from_new = new_valid && new_ready;
    if (from_new || (rep_valid && rep_ready)) begin
      pass_t p;
      t = from_new ? int'(new_trk) : int'(rep_trk);
      if (ent[t].has_result) replays++;
      if (ent[t].chained && !ent[t].has_result) chained_lookups++;
      ent[t].in_pipe = 1'b1;
      ent[t].eligible_since = -1;
      if (ent[t].waiting) begin
        ent[t].waiting = 1'b0;
        ent[t].woken   = 1'b0;
      end
      lookup_log.push_back('{t, ent[t].la, cycle, 0});
      p.trk   = t;
      p.start = cycle;
      p.set   = int'(ent[t].la[3+:SET_W]);
      p.way   = -1;
      passes.push_back(p);
    end
  endfunction

  function automatic void do_alloc();
    int t;
    logic [41:0] la;
    t  = int'(alloc_trk);
    la = alloc_la;
    check(!ent[t].live, $sformatf("testbench allocated live tracker %0d", t));
    ent[t] = '{default: 0};
    ent[t].live = 1'b1;
    ent[t].born = cycle;
    ent[t].cls = alloc_class;
    ent[t].op = alloc_opcode;
    ent[t].la = la;
    ent[t].src = alloc_src;
    ent[t].txn = alloc_txn;
    ent[t].eligible_since = cycle + 1;
    ent[t].releasable_since = -1;
    ent[t].wait_set = -1;
    if (!line_chain.exists(la)) line_chain[la] = {};
    ent[t].chained = line_chain[la].size() > 0;
    // A release of the same line in this cycle may or may not count as a hazard
    ent[t].fresh   = !ent[t].chained && !(released_now && released_la == la);
    for (int k = 0; k < TRACKERS; k++)
      if (!ackrec[k].on && ackrec[k].freed == cycle && ackrec[k].la == la) ent[t].fresh = 1'b0;
    for (int b = 0; b < LINE_BUFS; b++)
      if (!lbrec[b].on && lbrec[b].freed == cycle && lbrec[b].la == la) ent[t].fresh = 1'b0;
    // A line still being recalled makes a request with no older entry wait
    // for that victim entry before its first lookup
    if (rc_alloc_hit && !ent[t].chained) begin
      ent[t].fresh          = 1'b0;
      ent[t].waiting        = 1'b1;
      ent[t].woken          = 1'b0;
      ent[t].wait_kind      = W_RECALL;
      ent[t].wait_vic       = int'(rc_alloc_vic);
      ent[t].eligible_since = -1;
    end
    line_chain[la].push_back(t);
    alloc_log.push_back('{t, la, cycle, 0});
  endfunction

  // ==========================================================================
  // Snoop-filter side: results four cycles after P0
  // ==========================================================================
  function automatic logic [31:0] other_cores(input logic [4:0] src, input int count);
    logic [31:0] v;
    v = '0;
    while ($countones(
        v
    ) < count) begin
      int c;
      c = int'($urandom % 32);
      if (c != int'(src)) v[c] = 1'b1;
    end
    return v;
  endfunction

  // A holder that cannot release within the next few cycles, so the wait
  // that follows always ends with a release the unit sees afterwards
  function automatic bit set_has_stuck_holder(input int set, input int skip);
    for (int k = 0; k < TRACKERS; k++) begin
      bit soon;
      if (k == skip || !ent[k].live || !ent[k].hold || ent[k].set != set || ent[k].waiting ||
          !ent[k].has_result || !ent[k].need_ack || ent[k].ack_seen)
        continue;
      soon = 1'b0;
      foreach (inbox[i])
      if (inbox[i].trk == k && inbox[i].kind == M_ACK && inbox[i].due <= cycle + 8) soon = 1'b1;
      for (int j = 0; j < 2; j++) if (slot_next[j] && slot_next_trk[j] == k) soon = 1'b1;
      if (!soon) return 1'b1;
    end
    for (int k = 0; k < TRACKERS; k++) begin
      bit soon;
      if (!ackrec[k].on || !ackrec[k].hold || ackrec[k].set != set) continue;
      soon = 1'b0;
      foreach (inbox[i])
      if (inbox[i].trk == k && inbox[i].kind == M_ACK && inbox[i].due <= cycle + 8) soon = 1'b1;
      for (int j = 0; j < 2; j++) if (slot_next[j] && slot_next_trk[j] == k) soon = 1'b1;
      if (!soon) return 1'b1;
    end
    for (int b = 0; b < LINE_BUFS; b++) begin
      if (lbrec[b].on && lbrec[b].hold && lbrec[b].set == set && lbrec[b].need_ack && !lbrec[b].acked
          && lbrec[b].sent && lbrec[b].ack_due > cycle + 8)
        return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic void make_result(input pass_t p);
    int t;
    int combo;
    int pick;
    logic [WAYS-1:0] taken;
    logic [31:0] targets;
    t = p.trk;
    pick = int'($urandom % 100);
    case (ent[t].op)
      `CVH_REQ_READ_SHARED: combo = (pick < 40) ? C_RS_MEM : (pick < 85) ? C_RS_FWD : C_RS_SELF;
      `CVH_REQ_READ_UNIQUE:
      combo = (pick < 20) ? C_RU_GRANT_LOADED : (pick < 45) ? C_RU_GRANT_LATER :
              (pick < 70) ? C_RU_ONE : C_RU_MANY;
      `CVH_REQ_MAKE_UNIQUE:
      combo = (pick < 40) ? C_MU_UPGRADE : (pick < 60) ? C_MU_ALONE :
              (pick < 75) ? C_RU_GRANT_LATER : (pick < 88) ? C_RU_ONE : C_RU_MANY;
      `CVH_REQ_WRITE_BACK: combo = (pick < 70) ? C_WB : C_COMP;
      default: combo = C_COMP;
    endcase
    // The egress refuses a fast Grant for a tracker still waiting for CompAck
    if (combo == C_RU_GRANT_LOADED && ackrec[t].on) combo = C_RU_GRANT_LATER;
    if (ent[t].op <= `CVH_REQ_MAKE_UNIQUE && ($urandom % 100) < 12 && set_has_stuck_holder(
            p.set, t
        ))
      combo = C_WAIT;

    if (forced[t].size() > 0) combo = forced[t].pop_front();

    res_valid <= 1'b1;
    res_trk <= 6'(t);
    res_set <= SET_W'(p.set);
    res_wait_way <= 1'b0;
    res_wait_recall <= 1'b0;
    res_wait_free <= 1'b0;
    // Taken from the cycle rather than $urandom, so that the random tests keep
    // the stimulus their seeds gave before the victim waits were driven.
    res_wait_vic <= VIC_W'(cycle);
    res_hold_way <= 1'b0;
    res_way <= 4'($urandom % WAYS);
    res_snp_valid <= 1'b0;
    res_snp_op <= 3'($urandom);
    res_snp_targets <= $urandom;
    res_fwd_valid <= 1'b0;
    res_fwd_core <= 5'($urandom);
    res_grant <= 2'd0;
    res_rd_now <= 1'b0;
    res_rd_nofwd <= 1'b0;
    res_reply <= 2'd0;
    res_gstate <= `CVH_GSTATE_E;
    res_dirty <= 1'b0;
    res_need_ack <= 1'b1;

    ent[t].in_pipe = 1'b0;
    ent[t].combo   = combo;
    combo_count[combo]++;
    result_log.push_back('{t, ent[t].la, cycle, combo});
    if (combo == C_WAIT_RECALL || combo == C_WAIT_FREE) begin
      res_wait_recall <= combo == C_WAIT_RECALL;
      res_wait_free <= combo == C_WAIT_FREE;
      res_wait_vic <= VIC_W'(recall_vic);
      ent[t].has_result = 1'b1;
      ent[t].waiting = 1'b1;
      ent[t].woken = 1'b0;
      ent[t].wait_set = -1;
      ent[t].wait_kind = (combo == C_WAIT_RECALL) ? W_RECALL : W_FREE;
      ent[t].wait_vic = recall_vic;
      return;
    end
    if (combo == C_WAIT) begin
      res_wait_way <= 1'b1;
      ent[t].has_result = 1'b1;
      ent[t].waiting = 1'b1;
      ent[t].woken = 1'b0;
      ent[t].wait_set = p.set;
      ent[t].wait_kind = W_WAY;
      // With no holder of the set left the tracker must go on at once
      if (holds_of(p.set, t) == '0) begin
        ent[t].woken = 1'b1;
        ent[t].woken_at = cycle;
        ent[t].eligible_since = cycle + 1;
      end
      return;
    end

    ent[t].has_result = 1'b1;
    ent[t].waiting = 1'b0;
    ent[t].need_ack = 1'b1;
    ent[t].reply = 2'd0;
    ent[t].gstate = `CVH_GSTATE_E;
    case (combo)
      C_RS_MEM: ent[t].rd_now = 1'b1;
      C_RS_SELF: begin
        ent[t].rd_now = 1'b1;
        ent[t].gstate = `CVH_GSTATE_S;
      end
      C_RS_FWD: begin
        ent[t].snp1_want = 1'b1;
        ent[t].snp1_op = `CVH_SNP_SHARED_FWD;
        ent[t].snp1_targets = other_cores(ent[t].src, 1);
        ent[t].rd_nofwd = 1'b1;
        ent[t].gstate = `CVH_GSTATE_S;
      end
      C_RU_GRANT_LOADED, C_RU_GRANT_LATER: begin
        ent[t].rd_now = 1'b1;
        ent[t].grant  = (combo == C_RU_GRANT_LOADED) ? 2'd1 : 2'd2;
        // The fast Grant may be accepted on m_rsp in the result cycle itself
        if (combo == C_RU_GRANT_LOADED) begin
          if (!fg_next && ($urandom % 3) == 0) begin
            fg_sent_valid <= 1'b1;
            fg_sent_trk   <= 6'(t);
            fast_same_cycle++;
          end else begin
            timed_t g;
            g.trk = t;
            g.due = cycle + 1 + spread(6);
            fg_returns.push_back(g);
          end
        end
      end
      C_RU_ONE: begin
        ent[t].snp2_want = 1'b1;
        ent[t].snp2_core = 5'($clog2(other_cores(ent[t].src, 1)));
        ent[t].rd_nofwd  = 1'b1;
      end
      C_RU_MANY: begin
        targets = other_cores(ent[t].src, 2 + int'($urandom % 4));
        ent[t].snp2_want = 1'b1;
        ent[t].snp2_core = 5'($clog2(targets & -targets));
        ent[t].snp1_want = 1'b1;
        ent[t].snp1_op = `CVH_SNP_INVALIDATE;
        ent[t].snp1_targets = targets & ~(32'd1 << ent[t].snp2_core);
        ent[t].rd_nofwd = 1'b1;
      end
      C_MU_UPGRADE, C_MU_ALONE: begin
        ent[t].reply = 2'd1;
        ent[t].dirty = $urandom % 2;
        if (combo == C_MU_UPGRADE) begin
          ent[t].snp1_want = 1'b1;
          ent[t].snp1_op = `CVH_SNP_INVALIDATE;
          ent[t].snp1_targets = other_cores(ent[t].src, 1 + int'($urandom % 5));
        end
      end
      C_WB: begin
        ent[t].reply = 2'd3;
        ent[t].need_ack = 1'b0;
      end
      default: begin
        ent[t].reply = 2'd2;
        ent[t].need_ack = 1'b0;
      end
    endcase

    // A way for the entry, never one another live entry or pass holds
    ent[t].hold = (combo != C_COMP && combo != C_WB) || ($urandom % 2);
    if (forced_hold[t] >= 0) ent[t].hold = forced_hold[t] != 0;
    if (ent[t].hold) begin
      taken = holds_of(p.set, t);
      foreach (passes[i])
      if (passes[i].set == p.set && passes[i].way >= 0) taken[passes[i].way] = 1'b1;
      if (&taken) begin
        ent[t].hold = 1'b0;
      end else begin
        int w;
        do w = int'($urandom % WAYS); while (taken[w]);
        ent[t].set = p.set;
        ent[t].way = w;
        res_way <= 4'(w);
      end
    end

    res_hold_way <= ent[t].hold;
    res_snp_valid <= ent[t].snp1_want;
    res_snp_op <= ent[t].snp1_op;
    res_snp_targets <= ent[t].snp1_targets;
    res_fwd_valid <= ent[t].snp2_want;
    res_fwd_core <= ent[t].snp2_core;
    res_grant <= ent[t].grant;
    res_rd_now <= ent[t].rd_now;
    res_rd_nofwd <= ent[t].rd_nofwd;
    res_reply <= ent[t].reply;
    res_gstate <= ent[t].gstate;
    res_dirty <= ent[t].dirty;
    res_need_ack <= ent[t].need_ack;
  endfunction

  // ==========================================================================
  // Stimulus for the coming cycle
  // ==========================================================================
  function automatic void plan();
    int t;
    int n;

    // P0 readiness: at most one candidate taken per cycle
    new_ready_next = ($urandom % 100) < ready_rate;
    rep_ready_next = !new_ready_next && ($urandom % 100) < ready_rate;
    // A new candidate follows an allocation, else a replay may go
    if (directed) begin
      new_ready_next = alloc_valid;
      rep_ready_next = !alloc_valid;
    end

    // Busy-way query: the set in P1, else any set of the pool
    bw_set_next = int'(set_pool[$urandom%set_pool.size()]);
    foreach (passes[i]) if (passes[i].start == cycle) bw_set_next = passes[i].set;

    // Allocation
    alloc_next = 1'b0;
    if (!drain && ($urandom % 100) < alloc_rate && live_count() < live_max) begin
      t = int'($urandom % TRACKERS);
      for (int k = 0; k < TRACKERS; k++) begin
        int c;
        c = (t + k) % TRACKERS;
        if (!ent[c].live && trk_free[c] && cycle - free_since[c] > 3) begin
          alloc_next = 1'b1;
          alloc_next_trk = 6'(c);
          break;
        end
      end
    end

    // Scripted allocation
    alloc_fixed = 1'b0;
    if (orders.size() > 0 && orders[0].due <= cycle + 1) begin
      order_t o;
      o = orders.pop_front();
      if (o.due < cycle + 1) fail($sformatf("scripted allocation for cycle %0d missed", o.due));
      for (int c = 0; c < TRACKERS && !alloc_fixed; c++) begin
        if (!ent[c].live && trk_free[c] && cycle - free_since[c] > 3 && !ackrec[c].on) begin
          alloc_next       = 1'b1;
          alloc_fixed      = 1'b1;
          alloc_next_trk   = 6'(c);
          alloc_next_la    = o.la;
          alloc_next_op    = o.op;
          alloc_next_vic   = o.alloc_vic;
          forced[c].delete();
          if (o.first >= 0) forced[c].push_back(o.first);
          if (o.then >= 0) forced[c].push_back(o.then);
          forced_hold[c] = o.hold;
          serve_from[c]  = o.serve_from;
          ordered.push_back(c);
        end
      end
      if (!alloc_fixed) fail("no free tracker for a scripted allocation");
    end

    // Service of flags, one of each kind per cycle as the real units do
    snp_next = 1'b0;
    rd_issue_next = 1'b0;
    msg_next = 1'b0;
    t = int'($urandom % TRACKERS);
    for (int k = 0; k < TRACKERS; k++) begin
      int c;
      c = (t + k) % TRACKERS;
      if (cycle < serve_from[c]) continue;
      if (!snp_next && trk_snp_req[c] && !ent[c].busy_snp && want_snp(
              c
          ) && ($urandom % 100) < service_rate) begin
        snp_next = 1'b1;
        snp_next_trk = c;
        ent[c].busy_snp = 1'b1;
      end
      if (!rd_issue_next && trk_rd_req[c] && !ent[c].busy_rd && want_rd(
              c
          ) && ($urandom % 100) < service_rate) begin
        rd_issue_next = 1'b1;
        rd_issue_next_trk = c;
        ent[c].busy_rd = 1'b1;
      end
      if (!msg_next && trk_msg_req[c] && !ent[c].busy_msg && want_msg(
              c
          ) >= 0 && ($urandom % 100) < msg_rate) begin
        msg_next = 1'b1;
        msg_next_trk = c;
        ent[c].busy_msg = 1'b1;
      end
    end

    // Memory and write-data completions
    // A read of a detached buffer completes in the buffer, out of the
    // tracker's sight
    rd_done_next = 1'b0;
    foreach (rd_returns[i]) begin
      if (rd_returns[i].due <= cycle) begin
        if (lbrec[rd_returns[i].buf_idx].on) begin
          lbrec[rd_returns[i].buf_idx].done = 1'b1;
        end else begin
          rd_done_next = 1'b1;
          rd_done_next_trk = rd_returns[i].trk;
        end
        rd_returns.delete(i);
        break;
      end
    end
    serve_buffers();
    fg_next = 1'b0;
    foreach (fg_returns[i]) begin
      if (fg_returns[i].due <= cycle + 1) begin
        fg_next = 1'b1;
        fg_next_trk = fg_returns[i].trk;
        fg_returns.delete(i);
        break;
      end
    end
    wdata_next = 1'b0;
    foreach (wdata_returns[i]) begin
      if (wdata_returns[i].due <= cycle) begin
        wdata_next = 1'b1;
        wdata_next_trk = wdata_returns[i].trk;
        wdata_returns.delete(i);
        break;
      end
    end

    // Inbound responses: two slots and the data lane, preferring one entry
    slot_next[0] = 1'b0;
    slot_next[1] = 1'b0;
    drsp_next = 1'b0;
    n = 0;
    for (int i = 0; i < inbox.size() && n < 2; i++) begin
      if (inbox[i].due <= cycle && inbox[i].kind != M_DRSP) begin
        slot_next[n] = 1'b1;
        slot_next_trk[n] = inbox[i].trk;
        slot_next_kind[n] = inbox[i].kind;
        slot_next_core[n] = inbox[i].core;
        inbox.delete(i);
        i--;
        n++;
        if (n == 1) begin
          foreach (inbox[j]) begin
            if (inbox[j].trk == slot_next_trk[0] && inbox[j].kind != M_DRSP &&
                inbox[j].due <= cycle + 6) begin
              slot_next[1] = 1'b1;
              slot_next_trk[1] = inbox[j].trk;
              slot_next_kind[1] = inbox[j].kind;
              slot_next_core[1] = inbox[j].core;
              inbox.delete(j);
              n++;
              break;
            end
          end
        end
      end
    end
    foreach (inbox[i]) begin
      if (inbox[i].kind == M_DRSP && slot_next[0] && inbox[i].trk == slot_next_trk[0] &&
          inbox[i].due <= cycle + 6) begin
        drsp_next = 1'b1;
        drsp_next_trk = inbox[i].trk;
        drsp_next_core = inbox[i].core;
        inbox.delete(i);
        break;
      end
    end
    if (!drsp_next) begin
      foreach (inbox[i]) begin
        if (inbox[i].kind == M_DRSP && inbox[i].due <= cycle) begin
          drsp_next = 1'b1;
          drsp_next_trk = inbox[i].trk;
          drsp_next_core = inbox[i].core;
          inbox.delete(i);
          break;
        end
      end
    end

    // A stray message on a free slot now and then
    if (!slot_next[1] && ($urandom % 1000) < stray_rate) begin
      t = int'($urandom % TRACKERS);
      if (!ent[t].live && !ackrec[t].on && cycle - free_since[t] > 3
          && !(alloc_next && alloc_next_trk == t)) begin
        slot_next[1] = 1'b1;
        slot_next_trk[1] = t;
        slot_next_kind[1] = ($urandom % 2) ? M_STRAY_RSP : M_STRAY_ACK;
        slot_next_core[1] = int'($urandom % 32);
        proto_expect.push_back(cycle + 6);
        strays_sent++;
      end else if (ent[t].live && ent[t].has_result && !ent[t].waiting &&
                   !ent[t].snp1_want && !ent[t].snp2_want && !ent[t].need_ack && !ackrec[t].on) begin
        slot_next[1] = 1'b1;
        slot_next_trk[1] = t;
        slot_next_kind[1] = ($urandom % 2) ? M_STRAY_RSP : M_STRAY_ACK;
        slot_next_core[1] = int'($urandom % 32);
        proto_expect.push_back(cycle + 6);
        strays_sent++;
      end else if (ent[t].live && ent[t].has_result && !ackrec[t].on) begin
        // The requester is never snooped, and any other core never acks
        slot_next[1] = 1'b1;
        slot_next_trk[1] = t;
        slot_next_kind[1] = ($urandom % 2) ? M_STRAY_RSP : M_STRAY_ACK;
        slot_next_core[1] = slot_next_kind[1] == M_STRAY_RSP ? int'(ent[t].src)
                                                             : (int'(ent[t].src) + 1 + int'($urandom % 31)) % 32;
        proto_expect.push_back(cycle + 6);
        strays_sent++;
      end
    end
  endfunction

  // ==========================================================================
  // Clocking: sample in the middle of the cycle, drive after the edge
  // ==========================================================================
  bit bw_check_next;
  logic [WAYS-1:0] bw_must_next;
  logic [WAYS-1:0] bw_may_next;

  always @(negedge clk) begin
    res_next = 1'b0;
    if (!in_reset) begin
      monitor();
      plan();
      drive_buffers();
      // Bounds for the busy-way answer to this cycle's query
      bw_check_next = 1'b1;
      bw_must_next  = '0;
      bw_may_next   = '0;
      for (int t = 0; t < TRACKERS; t++) begin
        if (ent[t].live && ent[t].hold && ent[t].set == int'(bw_set)) begin
          bw_may_next[ent[t].way] = 1'b1;
          if (!(res_valid && int'(res_trk) == t) && !(rel_valid && int'(rel_trk) == t))
            bw_must_next[ent[t].way] = 1'b1;
        end
        if (!ent[t].live && free_since[t] == cycle && ent[t].set == int'(bw_set) && ent[t].way >= 0)
          bw_may_next[ent[t].way] = 1'b1;
        if (ackrec[t].hold && ackrec[t].set == int'(bw_set)) begin
          if (ackrec[t].on) begin
            bw_may_next[ackrec[t].way]  = 1'b1;
            bw_must_next[ackrec[t].way] = 1'b1;
          end else if (ackrec[t].freed == cycle) begin
            bw_may_next[ackrec[t].way] = 1'b1;
          end
        end
      end
      for (int b = 0; b < LINE_BUFS; b++) begin
        if (lbrec[b].on && lbrec[b].hold && lbrec[b].set == int'(bw_set)) begin
          bw_may_next[lbrec[b].way]  = 1'b1;
          bw_must_next[lbrec[b].way] = 1'b1;
        end
      end
    end else begin
      bw_check_next = 1'b0;
    end
  end

  always @(posedge clk) begin
    #1;
    cycle++;
    bw_check = bw_check_next;
    bw_must  = bw_must_next;
    bw_may   = bw_may_next;
    fg_sent_valid <= fg_next;
    fg_sent_trk <= 6'(fg_next_trk);
    res_valid <= 1'b0;
    if (!in_reset) begin
      while (passes.size() > 0 && passes[0].start + LOOKUP_DELAY <= cycle) begin
        make_result(passes[0]);
        void'(passes.pop_front());
        break;
      end
    end
    alloc_valid <= alloc_next;
    if (alloc_next) begin
      logic [41:0] la;
      int op_pick;
      la = make_la(set_pool[$urandom%set_pool.size()], int'($urandom % tag_count));
      op_pick = int'($urandom % 100);
      alloc_trk <= alloc_next_trk;
      alloc_la <= la;
      alloc_opcode <= (op_pick < 30) ? `CVH_REQ_READ_SHARED :
                      (op_pick < 55) ? `CVH_REQ_READ_UNIQUE :
                      (op_pick < 75) ? `CVH_REQ_MAKE_UNIQUE :
                      (op_pick < 88) ? `CVH_REQ_WRITE_BACK : `CVH_REQ_EVICT;
      if (alloc_fixed) begin
        alloc_la <= alloc_next_la;
        alloc_opcode <= alloc_next_op;
      end
      alloc_class <= 2'($urandom % 3);
      alloc_src <= 5'($urandom);
      alloc_txn <= 8'($urandom);
    end
    rc_alloc_hit <= alloc_next && alloc_fixed && alloc_next_vic >= 0;
    rc_alloc_vic <= VIC_W'(alloc_next_vic);

    // Scripted end of a recall and first free victim entry, held from then on
    if (recall_end_at >= 0 && cycle >= recall_end_at) vic_recalling[recall_vic] <= 1'b0;
    if (free_at >= 0 && cycle >= free_at) rc_entry_ok <= 1'b1;
    new_ready <= new_ready_next;
    rep_ready <= rep_ready_next;
    bw_set <= SET_W'(bw_set_next);
    snp_sent_valid <= snp_next;
    snp_sent_trk <= 6'(snp_next_trk);
    rd_issue_valid <= rd_issue_next;
    rd_issue_trk <= 6'(rd_issue_next_trk);
    rd_done_valid <= rd_done_next;
    rd_done_trk <= 6'(rd_done_next_trk);
    msg_sent_valid <= msg_next;
    msg_sent_trk <= 6'(msg_next_trk);
    wdata_done_valid <= wdata_next;
    wdata_done_trk <= 6'(wdata_next_trk);
    for (int j = 0; j < 2; j++) begin
      rsp_valid[j] <= slot_next[j] && (slot_next_kind[j] == M_RSP ||
                                       slot_next_kind[j] == M_FWDED ||
                                       slot_next_kind[j] == M_STRAY_RSP);
      rsp_fwded[j] <= slot_next[j] && slot_next_kind[j] == M_FWDED;
      ack_valid[j] <= slot_next[j] && (slot_next_kind[j] == M_ACK ||
                                       slot_next_kind[j] == M_STRAY_ACK);
      rsp_trk[j*6+:6] <= 6'(slot_next_trk[j]);
      rsp_src[j*5+:5] <= 5'(slot_next_core[j]);
    end
    drsp_valid <= drsp_next;
    drsp_trk   <= 6'(drsp_next_trk);
    drsp_src   <= 5'(drsp_next_core);
  end

  // Test code runs after the cycle's inputs are driven
  task automatic tick();
    @(posedge clk);
    #2;
  endtask

  task automatic ticks(input int n);
    repeat (n) tick();
  endtask

  task automatic idle_inputs();
    alloc_valid <= 1'b0;
    res_valid <= 1'b0;
    new_ready <= 1'b0;
    rep_ready <= 1'b0;
    snp_sent_valid <= 1'b0;
    rsp_valid <= '0;
    rsp_fwded <= '0;
    ack_valid <= '0;
    drsp_valid <= 1'b0;
    rd_issue_valid <= 1'b0;
    rd_done_valid <= 1'b0;
    msg_sent_valid <= 1'b0;
    wdata_done_valid <= 1'b0;
    fg_sent_valid <= 1'b0;
    alloc_next = 1'b0;
    fg_next = 1'b0;
    snp_next = 1'b0;
    rd_issue_next = 1'b0;
    rd_done_next = 1'b0;
    msg_next = 1'b0;
    wdata_next = 1'b0;
    slot_next[0] = 1'b0;
    slot_next[1] = 1'b0;
    drsp_next = 1'b0;
    new_ready_next = 1'b0;
    rep_ready_next = 1'b0;
  endtask

  task automatic reset_unit();
    rst_n <= 1'b0;
    in_reset = 1'b1;
    idle_inputs();
    reset_model();
    ticks(5);
    rst_n <= 1'b1;
    ticks(1);
    drain = 1'b1;
    in_reset = 1'b0;
    for (int t = 0; t < TRACKERS; t++) free_since[t] = cycle - 10;
    ticks(2);
    check(&trk_free, $sformatf("trk_free %016h after reset", trk_free));
    drain = 1'b0;
  endtask

  task automatic run(input int length);
    longint stop;
    int n;
    drain = 1'b0;
    stop  = cycle + length;
    while (cycle < stop) tick();
    // Drain: every entry must release
    drain = 1'b1;
    n = 0;
    while ((live_count() > 0 || ackrec_count() > 0 || lbrec_count() > 0) && n < 4000) begin
      tick();
      n++;
    end
    for (int t = 0; t < TRACKERS; t++)
      if (ent[t].live) fail($sformatf("tracker %0d never released (%s)", t, describe(t)));
    check(ackrec_count() == 0, "CompAck table entries left after drain");
    check(lbrec_count() == 0, "detached line buffers left after drain");
    ticks(10);
    check(&trk_free, $sformatf("trk_free %016h after drain", trk_free));
    check(proto_expect.size() == 0, "stray messages left without proto_err_valid");
  endtask

  task automatic report(input bit require_all);
    string missing;
    missing = "";
    for (int c = 0; c < COMBOS; c++) begin
      $display("INFO result %-34s %0d", combo_name[c], combo_count[c]);
      if (require_all && combo_count[c] == 0) missing = {missing, " [", combo_name[c], "]"};
    end
    $display("INFO two updates to one entry in a cycle %0d, three %0d", two_slots_one_entry,
             three_updates_one_entry);
    $display("INFO CompAck before the last response %0d, forwarded %0d", ack_before_response,
             forwarded);
    $display("INFO fast Grants accepted %0d, in the result cycle %0d", fast_grants,
             fast_same_cycle);
    $display("INFO chained lookups %0d, replays %0d, timeouts %0d, strays %0d", chained_lookups,
             replays, timeouts_seen, strays_sent);
    $display("INFO releases into the CompAck table %0d, cycles with a send held for CompAck %0d",
             ack_releases, acking_blocked);
    $display("INFO hand-offs to a line buffer %0d, line buffer timeouts %0d", handoffs, lb_timeouts);
    if (require_all) begin
      check(ack_releases > 0, "no release into the CompAck table");
      check(handoffs > 0, "no hand-off to a line buffer");
      check(acking_blocked > 0, "no send held while the previous CompAck was due");
      check(missing == "", {"results never exercised:", missing});
      check(two_slots_one_entry > 0, "no cycle with two responses to one entry");
      check(three_updates_one_entry > 0, "no cycle with three updates to one entry");
      check(chained_lookups > 0, "no chained lookup");
      check(replays > 0, "no replay after a wait for a way");
    end
  endtask

  // ==========================================================================
  // Directed cases
  // ==========================================================================
  localparam SETTLE_BOUND = 300;
  localparam LOOKUP_BOUND = 16;
  localparam DONE_BOUND = 120;
  string free_name[3] = '{"tracker release", "CompAck table entry", "line buffer"};

  task automatic directed_mode();
    directed     = 1'b1;
    alloc_rate   = 0;
    fixed_delay  = 2;
    service_rate = 100;
    msg_rate     = 100;
    long_rate    = 0;
    stray_rate   = 0;
    set_pool     = '{0};
  endtask

  function automatic bit unit_idle();
    return !alloc_next && !alloc_valid && live_count() == 0 && ackrec_count() == 0 && lbrec_count() == 0 &&
        orders.size() == 0 && inbox.size() == 0 && rd_returns.size() == 0;
  endfunction

  task automatic settle();
    int n;
    n = 0;
    while (!unit_idle() && n < SETTLE_BOUND) begin
      tick();
      n++;
    end
    if (!unit_idle()) fail($sformatf("unit not idle %0d cycles after a directed case", SETTLE_BOUND));
    ticks(6);
  endtask

  task automatic place(input longint due, input logic [41:0] la, input logic [3:0] op, input int first,
                       input int then, input int hold, input longint serve, input int alloc_vic = -1);
    orders.push_back('{due, la, op, first, then, hold, serve, alloc_vic});
  endtask

  function automatic longint nth_event(ref event_t log[$], input logic [41:0] la, input int trk, input int n,
                                       input longint from = 0);
    int seen;
    seen = 0;
    foreach (log[i]) begin
      if (log[i].la != la || (trk >= 0 && log[i].trk != trk) || log[i].cycle < from) continue;
      if (seen == n) return log[i].cycle;
      seen++;
    end
    return -1;
  endfunction

  function automatic int nth_kind(ref event_t log[$], input logic [41:0] la, input int n);
    int seen;
    seen = 0;
    foreach (log[i]) begin
      if (log[i].la != la) continue;
      if (seen == n) return log[i].kind;
      seen++;
    end
    return -1;
  endfunction

  function automatic void clear_logs();
    alloc_log.delete();
    lookup_log.delete();
    result_log.delete();
    free_log.delete();
    ordered.delete();
  endfunction

  // A second request to a line, allocated at a swept offset around the cycle
  // in which the line's older holder lets it go
  task automatic chain_at_release();
    int hits[3];
    for (int kind = 0; kind < 3; kind++) begin
      hits[kind] = 0;
      for (int d = 0; d <= 30; d++) begin
        longint base;
        longint alloc_b;
        longint free_a;
        longint lookup_b;
        longint free_b;
        logic [41:0] la;
        int second;
        settle();
        clear_logs();
        base = cycle + 3;
        la = make_la(8 + kind, 40 + d);

        // Older request and its way of letting the line go
        case (kind)
          FREE_TRACKER: place(base, la, `CVH_REQ_EVICT, C_COMP, -1, 0, base + 12);
          FREE_ACK:     place(base, la, `CVH_REQ_MAKE_UNIQUE, C_MU_ALONE, -1, 0, base + 12);
          default:      place(base, la, `CVH_REQ_READ_SHARED, C_RS_MEM, -1, 0, base + 12);
        endcase
        place(base + 6 + d, la, `CVH_REQ_EVICT, C_COMP, -1, 0, 0);
        settle();

        alloc_b  = nth_event(alloc_log, la, -1, 1);
        second  = ordered.size() == 2 ? ordered[1] : -1;
        free_a   = nth_event(free_log, la, -1, 0);
        free_b   = nth_event(free_log, la, -1, 1);
        lookup_b = nth_event(lookup_log, la, second, 0, alloc_b);
        check(alloc_b == base + 6 + d, $sformatf("second request allocated in cycle %0d, scripted for %0d", alloc_b,
              base + 6 + d));
        check(nth_kind(free_log, la, 0) == kind, $sformatf("older request let line %h go by %s, expected %s", la,
              free_name[nth_kind(free_log, la, 0)], free_name[kind]));
        if (alloc_b < 0 || free_a < 0 || lookup_b < 0 || free_b < 0) begin
          fail($sformatf("%s offset %0d: allocation %0d, older free %0d, lookup %0d, second free %0d", free_name[kind],
                         d, alloc_b, free_a, lookup_b, free_b));
          continue;
        end

        // Order: the second request is looked up only once the line is let go
        check(lookup_b > free_a, $sformatf(
              "%s offset %0d: second request looked up in cycle %0d, line let go in cycle %0d", free_name[kind], d,
              lookup_b, free_a));

        // Progress: looked up and done within a bound of the later of the two events
        check(lookup_b - (alloc_b > free_a ? alloc_b : free_a) <= LOOKUP_BOUND, $sformatf(
              "%s offset %0d: second request allocated in cycle %0d, line let go in %0d, looked up only in %0d",
              free_name[kind], d, alloc_b, free_a, lookup_b));
        check(free_b - free_a <= DONE_BOUND, $sformatf("%s offset %0d: second request done in cycle %0d, %0d after the first",
              free_name[kind], d, free_b, free_b - free_a));
        if (alloc_b == free_a) hits[kind]++;
      end
      $display("INFO %-22s allocations in the cycle the line was let go %0d of 31", free_name[kind], hits[kind]);
      check(hits[kind] > 0, $sformatf("%s: no allocation fell in the cycle the line was let go", free_name[kind]));
    end
  endtask

  // A miss told to wait for a way while the last holder of the set lets it go,
  // swept from before the busy-way query to after the result
  task automatic way_wait_release();
    int between[3];
    int same[3];
    // A holder that lets go later gets a later miss, so each sweep spans the query
    int lag[3] = '{0, 3, 14};
    for (int kind = 0; kind < 3; kind++) begin
      between[kind] = 0;
      same[kind]    = 0;
      for (int d = 0; d <= 30; d++) begin
        longint base;
        longint query;
        longint result;
        longint free_h;
        longint replay;
        longint done_m;
        logic [41:0] la_h;
        logic [41:0] la_m;
        int set;
        int miss;
        settle();
        clear_logs();
        base = cycle + 3;
        set  = 24 + kind;
        la_h = make_la(set, 60 + d);
        la_m = make_la(set, 120 + d);

        // Holder of a way of the set
        case (kind)
          FREE_TRACKER: place(base, la_h, `CVH_REQ_EVICT, C_COMP, -1, 1, base + 6 + d);
          FREE_ACK:     place(base, la_h, `CVH_REQ_MAKE_UNIQUE, C_MU_ALONE, -1, 1, base + 6 + d);
          default:      place(base, la_h, `CVH_REQ_READ_SHARED, C_RS_MEM, -1, 1, base + 6 + d);
        endcase

        // Miss told to wait, then served from memory on its replay
        place(base + 10 + lag[kind], la_m, `CVH_REQ_READ_SHARED, C_WAIT, C_RS_MEM, -1, 0);
        settle();

        miss   = ordered.size() == 2 ? ordered[1] : -1;
        query  = nth_event(lookup_log, la_m, miss, 0) + 1;
        result = nth_event(result_log, la_m, miss, 0);
        replay = nth_event(lookup_log, la_m, miss, 1);
        free_h = nth_event(free_log, la_h, -1, 0);
        done_m = nth_event(free_log, la_m, -1, 0);
        if (query <= 0 || result < 0 || free_h < 0) begin
          fail($sformatf("%s offset %0d: query %0d, wait result %0d, holder free %0d", free_name[kind], d, query,
                         result, free_h));
          continue;
        end
        check(nth_kind(free_log, la_h, 0) == kind, $sformatf("holder let its way go by %s, expected %s",
              free_name[nth_kind(free_log, la_h, 0)], free_name[kind]));

        // Progress: the waiting miss is looked up again and served
        if (replay < 0 || done_m < 0) begin
          fail($sformatf(
               "%s offset %0d: miss told to wait in cycle %0d (query in %0d), holder let go in %0d, %s",
               free_name[kind], d, result, query, free_h, replay < 0 ? "never looked up again" : "never done"));
          continue;
        end
        check(replay - (result > free_h ? result : free_h) <= LOOKUP_BOUND, $sformatf(
              "%s offset %0d: wait result in cycle %0d, holder let go in %0d, replay only in %0d", free_name[kind], d,
              result, free_h, replay));
        check(done_m - replay <= DONE_BOUND, $sformatf("%s offset %0d: miss replayed in cycle %0d, done only in %0d",
              free_name[kind], d, replay, done_m));

        // Order: no replay while the holder keeps its way
        check(replay > free_h, $sformatf("%s offset %0d: miss looked up again in cycle %0d, holder let go in %0d",
              free_name[kind], d, replay, free_h));
        if (free_h >= query && free_h <= result) between[kind]++;
        if (free_h == result) same[kind]++;
      end
      $display("INFO %-22s frees between the busy-way query and the wait result %0d, in the result cycle %0d",
               free_name[kind], between[kind], same[kind]);
      check(between[kind] > 0, $sformatf("%s: no free between the busy-way query and the wait result", free_name[kind]));
      check(same[kind] > 0, $sformatf("%s: no free in the cycle of the wait result", free_name[kind]));
    end
  endtask

  // A miss told to wait for a victim entry while that wait ends, swept from
  // before its lookup to after its result. The recall case also sweeps an
  // allocation that finds its line recalling. The wait ends by a level that
  // stays, as a recall that has ended or an entry that is free stays so until
  // the waiter's replay in this bench.
  task automatic victim_wait_release(input int wait_kind);
    int kinds;
    int between[2];
    int same[2];
    string kind_name[2];
    kinds = (wait_kind == W_RECALL) ? 2 : 1;
    kind_name[0] = (wait_kind == W_RECALL) ? "recall wait result" : "free entry wait result";
    kind_name[1] = "allocation while recalling";
    for (int kind = 0; kind < kinds; kind++) begin
      between[kind] = 0;
      same[kind]    = 0;
      for (int d = 0; d <= 30; d++) begin
        longint base;
        longint alloc_m;
        longint lookup;
        longint result;
        longint ends;
        longint replay;
        longint done_m;
        logic [41:0] la;
        int miss;
        settle();
        clear_logs();
        base = cycle + 3;
        la   = make_la(40 + kind, 200 + d);

        // The victim entry recalls, or none is free, from now until the end
        recall_vic = 1 + d;
        if (wait_kind == W_RECALL) begin
          vic_recalling[recall_vic] <= 1'b1;
          recall_end_at = base + d;
          ends = recall_end_at;
        end else begin
          rc_entry_ok <= 1'b0;
          free_at = base + d;
          ends = free_at;
        end

        // The miss waits, then is served from memory on its replay
        if (kind == 0) begin
          place(base + 10, la, `CVH_REQ_READ_SHARED, (wait_kind == W_RECALL) ? C_WAIT_RECALL : C_WAIT_FREE,
                C_RS_MEM, -1, 0);
        end else begin
          place(base + 10, la, `CVH_REQ_READ_SHARED, C_RS_MEM, -1, -1, 0, recall_vic);
        end
        settle();
        recall_end_at = -1;
        free_at = -1;
        check(!vic_recalling[recall_vic] && rc_entry_ok, "victim wait still driven after the case");

        miss    = ordered.size() == 1 ? ordered[0] : -1;
        alloc_m = nth_event(alloc_log, la, miss, 0);
        lookup  = nth_event(lookup_log, la, miss, 0);
        result  = nth_event(result_log, la, miss, 0);
        replay  = nth_event(lookup_log, la, miss, 1);
        done_m  = nth_event(free_log, la, -1, 0);
        if (kind == 1) begin
          // No lookup before the recall ends, and the first one is the replay
          replay = lookup;
          result = alloc_m;
        end
        if (alloc_m < 0 || result < 0 || replay < 0 || done_m < 0) begin
          fail($sformatf("%s offset %0d: allocation %0d, wait from %0d, wait ended %0d, replay %0d, done %0d",
                         kind_name[kind], d, alloc_m, result, ends, replay, done_m));
          continue;
        end
        check(nth_kind(result_log, la, 0) == ((kind == 1) ? C_RS_MEM : (wait_kind == W_RECALL) ? C_WAIT_RECALL :
              C_WAIT_FREE), $sformatf("%s offset %0d: first result %0d", kind_name[kind], d,
              nth_kind(result_log, la, 0)));

        // Order: no lookup while the wait holds
        check(replay > ends, $sformatf("%s offset %0d: looked up in cycle %0d, wait ended in %0d",
              kind_name[kind], d, replay, ends));

        // Progress: looked up soon after the later of the wait and its end, then done
        check(replay - (result > ends ? result : ends) <= LOOKUP_BOUND, $sformatf(
              "%s offset %0d: wait from cycle %0d, ended in %0d, replay only in %0d", kind_name[kind], d,
              result, ends, replay));
        check(done_m - replay <= DONE_BOUND, $sformatf("%s offset %0d: replayed in cycle %0d, done only in %0d",
              kind_name[kind], d, replay, done_m));
        if (kind == 0 && ends > lookup && ends <= result) between[kind]++;
        if (ends == result) same[kind]++;
      end
      if (kind == 0) begin
        $display("INFO %-26s ends between the lookup and the wait result %0d, in the result cycle %0d",
                 kind_name[kind], between[kind], same[kind]);
        check(between[kind] > 0, $sformatf("%s: no end between the lookup and the wait result", kind_name[kind]));
      end else begin
        $display("INFO %-26s recalls ending in the allocation cycle %0d", kind_name[kind], same[kind]);
      end
      check(same[kind] > 0, $sformatf("%s: no end in the cycle the wait began", kind_name[kind]));
    end
  endtask

  // ==========================================================================
  // Tests
  // ==========================================================================
  initial begin
    int length;
    rst_n = 1'b0;
    alloc_trk = '0;
    alloc_class = '0;
    alloc_opcode = '0;
    alloc_la = '0;
    alloc_src = '0;
    alloc_txn = '0;
    bw_set = '0;
    res_trk = '0;
    res_wait_way = 1'b0;
    res_hold_way = 1'b0;
    res_set = '0;
    res_way = '0;
    res_snp_valid = 1'b0;
    res_snp_op = '0;
    res_snp_targets = '0;
    res_fwd_valid = 1'b0;
    res_fwd_core = '0;
    res_grant = '0;
    res_rd_now = 1'b0;
    res_rd_nofwd = 1'b0;
    res_reply = '0;
    res_gstate = '0;
    res_dirty = 1'b0;
    res_need_ack = 1'b0;
    snp_sent_trk = '0;
    rsp_trk = '0;
    drsp_trk = '0;
    rd_issue_trk = '0;
    rd_done_trk = '0;
    trk_buf = '0;
    lb_held = '0;
    lb_wait_flags = '0;
    lb_line_hit = 1'b0;
    lb_line_idx = '0;
    lb_bw_ways = '0;
    lb_set_held = 1'b0;
    lb_free_hold = 1'b0;
    lb_free_set = '0;
    rc_alloc_hit = 1'b0;
    rc_alloc_vic = '0;
    vic_recalling = '0;
    rc_entry_ok = 1'b1;
    res_wait_free = 1'b0;
    res_wait_recall = 1'b0;
    res_wait_vic = '0;
    msg_sent_trk = '0;
    wdata_done_trk = '0;
    fg_sent_trk = '0;
    for (int c = 0; c < ALL_COMBOS; c++) combo_count[c] = 0;
    idle_inputs();
    if (!$value$plusargs("test=%s", test_name)) test_name = "trk_random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("length=%d", length)) length = 6000;
    void'($urandom(seed));
    reset_model();
    reset_unit();

    case (test_name)
      // Few lines, so most requests wait behind an older one
      "trk_chain": begin
        set_pool   = '{3, 7};
        tag_count  = 2;
        alloc_rate = 50;
        run(length);
        report(1'b0);
        check(chained_lookups > 20, "too few chained lookups");
      end
      "trk_random": begin
        set_pool   = '{1, 2, 5, 9, 17, 33};
        tag_count  = 6;
        stray_rate = 4;
        run(length);
        report(1'b1);
      end
      // Memory returns fast and m_rsp is slow, so data is ready before a Grant goes
      "trk_grant_order": begin
        set_pool  = '{1, 2, 5, 9};
        tag_count = 8;
        msg_rate  = 8;
        run(length);
        report(1'b0);
      end
      // Slow service, so entries live long and time out
      "trk_timeout": begin
        set_pool = '{4, 8};
        tag_count = 8;
        service_rate = 20;
        long_rate = 25;
        alloc_rate = 10;
        run(length);
        report(1'b0);
        check(timeouts_seen > 0, "no timeout seen");
      end
      "chain_at_release": begin
        directed_mode();
        chain_at_release();
      end
      "way_wait_release": begin
        directed_mode();
        way_wait_release();
      end
      "victim_recall_wait_release": begin
        directed_mode();
        victim_wait_release(W_RECALL);
      end
      "victim_free_wait_release": begin
        directed_mode();
        victim_wait_release(W_FREE);
      end
      default: fail({"unknown test ", test_name});
    endcase

    $display("INFO %0d checks", checks);
    if (errors == 0 && checks > 0) $display("PASS %s seed=%0d", test_name, seed);
    else $display("FAIL %s seed=%0d errors=%0d", test_name, seed, errors);
    $finish;
  end

  // Cycle watchdog
  initial begin
    int limit;
    if (!$value$plusargs("max_cycles=%d", limit)) limit = 100000;
    forever begin
      @(posedge clk);
      if (cycle > limit) begin
        $display("FAIL %s seed=%0d watchdog at cycle %0d", test_name, seed, cycle);
        $finish;
      end
    end
  end

endmodule
