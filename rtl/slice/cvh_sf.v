// ============================================================================
// cvh_sf.v
// Snoop-filter lookup pipeline P0 to P4
// ============================================================================
`include "cvh_defs.vh"
`include "cvh_regs.vh"

module cvh_sf #(
    parameter SF_SETS  = 8192,
    parameter TRACKERS = 64
) (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire [`CVH_SLICE_W-1:0] slice_id,
    output wire                    init_done,

    // New lookup candidate
    input  wire                        new_valid,
    output wire                        new_ready,
    input  wire [$clog2(TRACKERS)-1:0] new_trk,
    input  wire [   `CVH_REQ_OP_W-1:0] new_opcode,
    input  wire [       `CVH_LA_W-1:0] new_la,
    input  wire [     `CVH_CORE_W-1:0] new_src,

    // Replayed or pending lookup candidate
    input  wire                        rep_valid,
    output wire                        rep_ready,
    input  wire [$clog2(TRACKERS)-1:0] rep_trk,
    input  wire [   `CVH_REQ_OP_W-1:0] rep_opcode,
    input  wire [       `CVH_LA_W-1:0] rep_la,
    input  wire [     `CVH_CORE_W-1:0] rep_src,

    // Busy-way query, with every way counted busy under bw_full
    output wire [ $clog2(SF_SETS)-1:0] bw_set,
    output wire [$clog2(TRACKERS)-1:0] bw_trk,
    input  wire [                11:0] bw_ways,
    input  wire                        bw_full,

    // Recall queries
    output wire [ `CVH_LA_W-4:0] rc_query_line,
    input  wire                  rc_query_hit,
    input  wire [`CVH_VIC_W-1:0] rc_query_vic,
    input  wire                  rc_entry_ok,
    output wire                  recall_take,

    // Lookup result
    output reg                        res_valid,
    output reg [$clog2(TRACKERS)-1:0] res_trk,
    output reg                        res_wait_way,
    output reg                        res_wait_free,
    output reg                        res_wait_park,
    output reg                        res_wait_recall,
    output reg [      `CVH_VIC_W-1:0] res_wait_vic,
    output reg                        res_hold_way,
    output reg [ $clog2(SF_SETS)-1:0] res_set,
    output reg [                 3:0] res_way,
    output reg                        res_snp_valid,
    output reg [   `CVH_SNP_OP_W-1:0] res_snp_op,
    output reg [      `CVH_CORES-1:0] res_snp_targets,
    output reg                        res_fwd_valid,
    output reg [     `CVH_CORE_W-1:0] res_fwd_core,
    output reg [                 1:0] res_grant,
    output reg                        res_rd_now,
    output reg                        res_rd_nofwd,
    output reg [                 1:0] res_reply,
    output reg [   `CVH_GSTATE_W-1:0] res_gstate,
    output reg                        res_dirty,
    output reg                        res_need_ack,
    output reg                        res_recall_valid,
    output reg [       `CVH_LA_W-1:0] res_recall_la,
    output reg [    `CVH_STATE_W-1:0] res_recall_state,
    output reg [      `CVH_CORES-1:0] res_recall_presence,

    // Fast Grant
    output wire                        fg_valid,
    output wire [$clog2(TRACKERS)-1:0] fg_trk,
    input  wire                        fg_ready,

    // Scrubber controls
    input wire                              scrub_en,
    input wire [`CVH_SCRUB_RATE_RATE_W-1:0] scrub_rate,

    // Injection into written rows
    input  wire                             inj_arm,
    input  wire                             inj_double,
    input  wire                             inj_repeat,
    input  wire                             inj_random,
    input  wire [`CVH_INJ_INTERVAL_N_W-1:0] inj_interval,
    input  wire [   `CVH_INJ_POS_BIT_W-1:0] inj_bit,
    input  wire [  `CVH_INJ_POS_WORD_W-1:0] inj_word,
    output wire                             inj_done,

    // Error reports: pass SF_CORR, pass SF_UNCORR, scrubber SF_CORR,
    // scrubber SF_UNCORR
    output wire [4*`CVH_ERR_REP_W-1:0] err_reports,

    // Set with an uncorrectable entry
    output reg                       recover_valid,
    output reg [$clog2(SF_SETS)-1:0] recover_set,

    // Set recovery
    input  wire                         rcv_drop,
    input  wire [                  1:0] rcv_park_valid,
    input  wire [2*$clog2(SF_SETS)-1:0] rcv_park_set,
    input  wire                         rcv_row_req,
    input  wire [  $clog2(SF_SETS)-1:0] rcv_row_set,
    output wire                         rcv_row_done,

    // Banks and write queue
    output wire                                                 init_active,
    output wire [`CVH_SF_ROW_ADDR_W(SF_SETS/`CVH_SF_BANKS)-1:0] init_row,
    output wire                                                 row_rd_valid,
    output wire [                          $clog2(SF_SETS)-1:0] row_rd_set,
    input  wire [                   `CVH_SF_ROW_W(SF_SETS)-1:0] row_rd_data,
    output wire                                                 row_wr_valid,
    output wire [                          $clog2(SF_SETS)-1:0] row_wr_set,
    output wire [                   `CVH_SF_ROW_W(SF_SETS)-1:0] row_wr_data,
    input  wire [    `CVH_SF_BANKS*$clog2(`CVH_SF_SLOTS+1)-1:0] queue_count
);

  // ==========================================================================
  // Sizes
  // ==========================================================================

  `include "cvh_secded_w.vh"

  localparam TRK_W = $clog2(TRACKERS);
  localparam SET_W = $clog2(SF_SETS);
  localparam BANKS = `CVH_SF_BANKS;
  localparam BANK_W = 2;
  localparam ROWS = SF_SETS / BANKS;
  localparam WAYS = 12;
  localparam WAY_W = 4;
  localparam CORES = `CVH_CORES;
  localparam CORE_W = `CVH_CORE_W;
  localparam STATE_W = `CVH_STATE_W;
  localparam OP_W = `CVH_REQ_OP_W;
  localparam VIC_W = `CVH_VIC_W;
  localparam LA_W = `CVH_LA_W;
  localparam SET_LSB = 3;
  localparam TAG_LSB = SET_LSB + SET_W;
  localparam TAG_W = `CVH_LA_W - TAG_LSB;
  localparam ENTRY_W = CORE_W + CORES + STATE_W + TAG_W;
  localparam CHECK_W = cvh_secded_check_w(ENTRY_W);
  localparam CODE_W = ENTRY_W + CHECK_W;
  localparam DATA_ROW_W = WAYS * ENTRY_W;
  localparam CODE_ROW_W = WAYS * CODE_W;
  localparam SYN_ROW_W = WAYS * CHECK_W;
  localparam ERR_CNT_W = $clog2(WAYS + 1);
  localparam ERR_W = `CVH_ERR_REP_W;

  // P0 keeps at most four rows of a bank queued or in P1 to P4, which lets a
  // bank take a pass on most cycles. A bank drains in every cycle it is not
  // read, so no more than two rows of one bank and three rows in all are ever
  // waiting at once. The banks share three queue slots.
  localparam WRITE_BUDGET = 4;
  localparam QUEUE_SLOTS = `CVH_SF_SLOTS;
  localparam CNT_W = $clog2(QUEUE_SLOTS + 1);
  localparam BUDGET_W = $clog2(QUEUE_SLOTS + 4 + 1);

  localparam [1:0] GRANT_NONE = 2'd0;
  localparam [1:0] GRANT_SENT = 2'd1;
  localparam [1:0] GRANT_LATER = 2'd2;

  // ==========================================================================
  // Initialization
  // ==========================================================================

  cvh_sf_init #(
      .ROWS(ROWS)
  ) u_init (
      .clk   (clk),
      .rst_n (rst_n),
      .active(init_active),
      .row   (init_row),
      .done  (init_done)
  );

  // ==========================================================================
  // Scrubber
  // ==========================================================================

  wire             scrub_valid;
  wire [SET_W-1:0] scrub_set;
  wire             scrub_go;
  wire             scrub_again;

  cvh_sf_scrub #(
      .SF_SETS(SF_SETS)
  ) u_scrub (
      .clk      (clk),
      .rst_n    (rst_n),
      .init_done(init_done),
      .enable   (scrub_en),
      .rate     (scrub_rate),
      .valid    (scrub_valid),
      .set      (scrub_set),
      .take     (scrub_go),
      .again    (scrub_again),
      .again_set(recover_set)
  );

  // ==========================================================================
  // Stage registers
  // ==========================================================================

  // Pass in P1. A scrub pass reads and corrects its set but reports no result.
  // A recovery pass writes the all-invalid row and reports nothing.
  reg                   p1_valid_reg;
  reg                   p1_scrub_reg;
  reg                   p1_rcv_reg;
  reg  [     TRK_W-1:0] p1_trk_reg;
  reg  [      OP_W-1:0] p1_op_reg;
  reg  [    CORE_W-1:0] p1_src_reg;
  reg  [     SET_W-1:0] p1_set_reg;
  reg  [     TAG_W-1:0] p1_tag_reg;

  // Pass in P2
  reg                   p2_valid_reg;
  reg                   p2_scrub_reg;
  reg                   p2_rcv_reg;
  reg  [     TRK_W-1:0] p2_trk_reg;
  reg  [      OP_W-1:0] p2_op_reg;
  reg  [    CORE_W-1:0] p2_src_reg;
  reg  [     SET_W-1:0] p2_set_reg;
  reg  [     TAG_W-1:0] p2_tag_reg;

  // Pass in P3
  reg                   p3_valid_reg;
  reg                   p3_scrub_reg;
  reg                   p3_rcv_reg;
  reg  [     TRK_W-1:0] p3_trk_reg;
  reg  [      OP_W-1:0] p3_op_reg;
  reg  [    CORE_W-1:0] p3_src_reg;
  reg  [     SET_W-1:0] p3_set_reg;
  reg  [     TAG_W-1:0] p3_tag_reg;
  reg  [      WAYS-1:0] p3_corr_reg;
  reg  [      WAYS-1:0] p3_uncorr_reg;
  reg  [ SYN_ROW_W-1:0] p3_syn_reg;
  reg  [      WAYS-1:0] p3_busy_reg;
  reg                   p3_rc_hit_reg;
  reg  [     VIC_W-1:0] p3_rc_vic_reg;
  reg  [CODE_ROW_W-1:0] p3_row_reg;

  // Pass in P4
  reg                   p4_valid_reg;
  reg                   p4_scrub_reg;
  reg                   p4_rcv_reg;
  reg                   p4_park_reg;
  reg  [     TRK_W-1:0] p4_trk_reg;
  reg  [      OP_W-1:0] p4_op_reg;
  reg  [    CORE_W-1:0] p4_src_reg;
  reg  [     SET_W-1:0] p4_set_reg;
  reg  [     TAG_W-1:0] p4_tag_reg;
  reg                   p4_corr_reg;
  reg                   p4_uncorr_reg;
  reg  [ ERR_CNT_W-1:0] p4_corr_count_reg;
  reg  [     WAY_W-1:0] p4_corr_way_reg;
  reg  [   CHECK_W-1:0] p4_corr_syn_reg;
  reg  [ ERR_CNT_W-1:0] p4_uncorr_count_reg;
  reg  [     WAY_W-1:0] p4_uncorr_way_reg;
  reg  [   CHECK_W-1:0] p4_uncorr_syn_reg;
  reg                   p4_hit_reg;
  reg  [     WAY_W-1:0] p4_way_reg;
  reg                   p4_alloc_ok_reg;
  reg                   p4_victim_ok_reg;
  reg                   p4_rc_hit_reg;
  reg  [     VIC_W-1:0] p4_rc_vic_reg;
  reg  [   STATE_W-1:0] p4_hit_state_reg;
  reg  [     CORES-1:0] p4_hit_presence_reg;
  reg  [    CORE_W-1:0] p4_hit_fwd_reg;
  reg                   p4_r_in_p_reg;
  reg                   p4_pr_empty_reg;
  reg  [     CORES-1:0] p4_lowest_bit_reg;
  reg  [    CORE_W-1:0] p4_lowest_idx_reg;
  reg                   p4_fwd_other_reg;
  reg  [CODE_ROW_W-1:0] p4_row_reg;

  // ==========================================================================
  // P0: candidate choice
  // ==========================================================================

  // LA[2:0] only select the slice
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ `CVH_LA_W-1:0] new_la_used = new_la;
  wire [ `CVH_LA_W-1:0] rep_la_used = rep_la;
  /* verilator lint_on UNUSEDSIGNAL */

  wire [     SET_W-1:0] new_set = new_la_used[SET_LSB+:SET_W];
  wire [     SET_W-1:0] rep_set = rep_la_used[SET_LSB+:SET_W];
  wire [    BANK_W-1:0] new_bank = new_set[BANK_W-1:0];
  wire [    BANK_W-1:0] rep_bank = rep_set[BANK_W-1:0];

  // Same-set interlock
  function pass_on_set(input [SET_W-1:0] set);
    pass_on_set = (p1_valid_reg && p1_set_reg == set) || (p2_valid_reg && p2_set_reg == set) ||
        (p3_valid_reg && p3_set_reg == set) || (p4_valid_reg && p4_set_reg == set);
  endfunction

  // Rows per bank that are queued or will be queued by a pass in P1 to P4.
  // The room of a bank is found ahead for every queue count from the stage
  // registers alone, and the count from the store only selects it. This keeps
  // the count off the adder, on the critical path to rcv_row_done.
  localparam COUNTS = 1 << CNT_W;

  reg     [    BUDGET_W-1:0] bank_flight;
  reg     [    BUDGET_W-1:0] bank_writes;
  reg     [BANKS*COUNTS-1:0] bank_fits;
  integer                    b;
  integer                    queued;
  always @* begin
    bank_flight = {BUDGET_W{1'b0}};
    bank_writes = {BUDGET_W{1'b0}};
    for (b = 0; b < BANKS; b = b + 1) begin
      bank_flight = {BUDGET_W{1'b0}}
          + {{(BUDGET_W - 1) {1'b0}}, p1_valid_reg && p1_set_reg[BANK_W-1:0] == b[BANK_W-1:0]}
          + {{(BUDGET_W - 1) {1'b0}}, p2_valid_reg && p2_set_reg[BANK_W-1:0] == b[BANK_W-1:0]}
          + {{(BUDGET_W - 1) {1'b0}}, p3_valid_reg && p3_set_reg[BANK_W-1:0] == b[BANK_W-1:0]}
          + {{(BUDGET_W - 1) {1'b0}}, p4_valid_reg && p4_set_reg[BANK_W-1:0] == b[BANK_W-1:0]};
      for (queued = 0; queued < COUNTS; queued = queued + 1) begin
        bank_writes = {{(BUDGET_W - CNT_W) {1'b0}}, queued[CNT_W-1:0]} + bank_flight;
        bank_fits[b*COUNTS+queued] = (bank_writes < WRITE_BUDGET);
      end
    end
  end

  // Queue count selects the room of its bank
  reg     [COUNTS-1:0] fits;
  reg     [ BANKS-1:0] bank_room;
  integer              bank;
  always @* begin
    fits = {COUNTS{1'b0}};
    for (bank = 0; bank < BANKS; bank = bank + 1) begin
      fits = bank_fits[bank*COUNTS+:COUNTS];
      bank_room[bank] = fits[queue_count[bank*CNT_W+:CNT_W]];
    end
  end

  // The recovery row write goes ahead of lookups. Like every other row write
  // it is a pass from P0, so it stays inside the bank budget and queues
  // behind older writes of its set.
  wire [BANK_W-1:0] rcv_bank = rcv_row_set[BANK_W-1:0];
  wire rcv_go = init_done && rcv_row_req && !pass_on_set(rcv_row_set) && bank_room[rcv_bank];

  assign rcv_row_done = rcv_go;

  // Replays go first because they are older. A new candidate that is passed
  // over becomes a pending lookup and is replayed later.
  wire rep_go = init_done && !rcv_go && rep_valid && !pass_on_set(rep_set) && bank_room[rep_bank];
  wire new_go = init_done && !rcv_go && new_valid && !pass_on_set(new_set) && bank_room[new_bank];

  assign rep_ready = rep_go;
  assign new_ready = new_go && !rep_go;

  // The scrubber takes only a cycle in which no lookup or row write is offered
  wire [BANK_W-1:0] scrub_bank = scrub_set[BANK_W-1:0];
  wire              scrub_free = !pass_on_set(scrub_set) && bank_room[scrub_bank];
  assign scrub_go = init_done && scrub_valid && !rcv_row_req && !rep_valid && !new_valid
                    && scrub_free;

  always @(posedge clk) begin
    if (!rst_n) begin
      p1_valid_reg <= 1'b0;
    end else begin
      p1_valid_reg <= rcv_go || rep_go || new_go || scrub_go;
    end
  end

  always @(posedge clk) begin
    p1_scrub_reg <= !rcv_go && !rep_go && !new_go;
    p1_rcv_reg   <= rcv_go;
    p1_set_reg   <= rcv_go ? rcv_row_set : rep_go ? rep_set : new_go ? new_set : scrub_set;
    if (rep_go) begin
      p1_trk_reg <= rep_trk;
      p1_op_reg  <= rep_opcode;
      p1_src_reg <= rep_src;
      p1_tag_reg <= rep_la_used[TAG_LSB+:TAG_W];
    end else begin
      p1_trk_reg <= new_trk;
      p1_op_reg  <= new_opcode;
      p1_src_reg <= new_src;
      p1_tag_reg <= new_la_used[TAG_LSB+:TAG_W];
    end
  end

  // ==========================================================================
  // Banks
  // ==========================================================================

  // The banks and their write queue are a unit of their own (cvh_sf_store).
  // A row read in P1 returns in P2, and P4 pushes the rows it writes.
  wire [CODE_ROW_W-1:0] wq_data;
  wire                  wq_push_any;

  assign row_rd_valid  = p1_valid_reg;
  assign row_rd_set    = p1_set_reg;
  assign row_wr_valid  = wq_push_any;
  assign row_wr_set    = p4_set_reg;
  assign row_wr_data   = wq_data;

  // ==========================================================================
  // P1: row read, busy-way and recall queries
  // ==========================================================================

  assign bw_set        = p1_set_reg;
  assign bw_trk        = p1_trk_reg;
  assign rc_query_line = {p1_tag_reg, p1_set_reg};

  always @(posedge clk) begin
    if (!rst_n) begin
      p2_valid_reg <= 1'b0;
    end else begin
      p2_valid_reg <= p1_valid_reg;
    end
  end

  always @(posedge clk) begin
    p2_scrub_reg <= p1_scrub_reg;
    p2_rcv_reg   <= p1_rcv_reg;
    p2_trk_reg   <= p1_trk_reg;
    p2_op_reg    <= p1_op_reg;
    p2_src_reg   <= p1_src_reg;
    p2_set_reg   <= p1_set_reg;
    p2_tag_reg   <= p1_tag_reg;
  end

  // ==========================================================================
  // P2: decode and correction
  // ==========================================================================

  wire [CODE_ROW_W-1:0] p2_fixed_row;
  wire [      WAYS-1:0] p2_corr;
  wire [      WAYS-1:0] p2_uncorr;
  wire [ SYN_ROW_W-1:0] p2_syn;

  cvh_sf_dec #(
      .ENTRIES(WAYS),
      .DATA_W (ENTRY_W),
      .CHECK_W(CHECK_W)
  ) u_dec (
      .code      (row_rd_data),
      .code_out  (p2_fixed_row),
      .err_corr  (p2_corr),
      .err_uncorr(p2_uncorr),
      .syndrome  (p2_syn)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      p3_valid_reg <= 1'b0;
    end else begin
      p3_valid_reg <= p2_valid_reg;
    end
  end

  always @(posedge clk) begin
    p3_scrub_reg  <= p2_scrub_reg;
    p3_rcv_reg    <= p2_rcv_reg;
    p3_trk_reg    <= p2_trk_reg;
    p3_op_reg     <= p2_op_reg;
    p3_src_reg    <= p2_src_reg;
    p3_set_reg    <= p2_set_reg;
    p3_tag_reg    <= p2_tag_reg;
    p3_corr_reg   <= p2_corr;
    p3_uncorr_reg <= p2_uncorr;
    p3_syn_reg    <= p2_syn;
    p3_busy_reg   <= bw_ways | {WAYS{bw_full}};
    p3_rc_hit_reg <= rc_query_hit;
    p3_rc_vic_reg <= rc_query_vic;
    p3_row_reg    <= p2_fixed_row;
  end

  // ==========================================================================
  // P3: tag compare and way choice
  // ==========================================================================

  // Entries without their check bits
  wire [DATA_ROW_W-1:0] p3_data_row;

  genvar d;
  generate
    for (d = 0; d < WAYS; d = d + 1) begin : g_data
      assign p3_data_row[d*ENTRY_W+:ENTRY_W] = p3_row_reg[d*CODE_W+:ENTRY_W];
    end
  endgenerate

  // Victim start position, from a Galois LFSR (x^16 + x^14 + x^13 + x^11 + 1).
  // Values 12 to 15 fold onto ways 0 to 3.
  reg  [    15:0] lfsr_reg;
  reg  [WAYS-1:0] start_mask_reg;

  wire [     3:0] start_way = (lfsr_reg[3:2] == 2'b11) ? {2'b00, lfsr_reg[1:0]} : lfsr_reg[3:0];

  always @(posedge clk) begin
    if (!rst_n) begin
      lfsr_reg       <= 16'hace1;
      start_mask_reg <= {WAYS{1'b1}};
    end else begin
      lfsr_reg       <= {1'b0, lfsr_reg[15:1]} ^ ({16{lfsr_reg[0]}} & 16'hb400);
      start_mask_reg <= {WAYS{1'b1}} << start_way;
    end
  end

  wire               p3_hit;
  wire [  WAY_W-1:0] p3_way;
  wire               p3_alloc_ok;
  wire               p3_victim_ok;
  wire [STATE_W-1:0] p3_hit_state;
  wire [  CORES-1:0] p3_hit_presence;
  wire [ CORE_W-1:0] p3_hit_fwd;
  wire               p3_r_in_p;
  wire               p3_pr_empty;
  wire [  CORES-1:0] p3_lowest_bit;
  wire [ CORE_W-1:0] p3_lowest_idx;
  wire               p3_fwd_other;

  cvh_sf_lookup #(
      .TAG_W(TAG_W)
  ) u_lookup (
      .row         (p3_data_row),
      .tag         (p3_tag_reg),
      .src         (p3_src_reg),
      .busy        (p3_busy_reg),
      .start_mask  (start_mask_reg),
      .hit         (p3_hit),
      .way         (p3_way),
      .alloc_ok    (p3_alloc_ok),
      .victim_ok   (p3_victim_ok),
      .hit_state   (p3_hit_state),
      .hit_presence(p3_hit_presence),
      .hit_fwd     (p3_hit_fwd),
      .r_in_p      (p3_r_in_p),
      .pr_empty    (p3_pr_empty),
      .lowest_bit  (p3_lowest_bit),
      .lowest_idx  (p3_lowest_idx),
      .fwd_other   (p3_fwd_other)
  );

  // A pass on a set marked for recovery writes nothing and parks its tracker.
  // A pass of the set reaches P3 only after the pass that found the error has
  // left P4 and the mark has been set.
  wire p3_marked = (rcv_park_valid[0] && p3_set_reg == rcv_park_set[0+:SET_W])
                   || (rcv_park_valid[1] && p3_set_reg == rcv_park_set[SET_W+:SET_W]);

  // Corrected and uncorrectable entries of the row
  wire [ERR_CNT_W-1:0] p3_corr_count;
  wire [    WAY_W-1:0] p3_corr_way;
  wire [  CHECK_W-1:0] p3_corr_syn;
  wire [ERR_CNT_W-1:0] p3_uncorr_count;
  wire [    WAY_W-1:0] p3_uncorr_way;
  wire [  CHECK_W-1:0] p3_uncorr_syn;

  cvh_sf_err_tally #(
      .ENTRIES(WAYS),
      .SYN_W  (CHECK_W)
  ) u_corr_tally (
      .flags         (p3_corr_reg),
      .syndromes     (p3_syn_reg),
      .count         (p3_corr_count),
      .first         (p3_corr_way),
      .first_syndrome(p3_corr_syn)
  );

  cvh_sf_err_tally #(
      .ENTRIES(WAYS),
      .SYN_W  (CHECK_W)
  ) u_uncorr_tally (
      .flags         (p3_uncorr_reg),
      .syndromes     (p3_syn_reg),
      .count         (p3_uncorr_count),
      .first         (p3_uncorr_way),
      .first_syndrome(p3_uncorr_syn)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      p4_valid_reg <= 1'b0;
    end else begin
      p4_valid_reg <= p3_valid_reg;
    end
  end

  always @(posedge clk) begin
    p4_scrub_reg        <= p3_scrub_reg;
    p4_rcv_reg          <= p3_rcv_reg;
    p4_park_reg         <= !p3_rcv_reg && p3_marked;
    p4_trk_reg          <= p3_trk_reg;
    p4_op_reg           <= p3_op_reg;
    p4_src_reg          <= p3_src_reg;
    p4_set_reg          <= p3_set_reg;
    p4_tag_reg          <= p3_tag_reg;
    p4_corr_reg         <= |p3_corr_reg;
    p4_uncorr_reg       <= |p3_uncorr_reg;
    p4_corr_count_reg   <= p3_corr_count;
    p4_corr_way_reg     <= p3_corr_way;
    p4_corr_syn_reg     <= p3_corr_syn;
    p4_uncorr_count_reg <= p3_uncorr_count;
    p4_uncorr_way_reg   <= p3_uncorr_way;
    p4_uncorr_syn_reg   <= p3_uncorr_syn;
    p4_hit_reg          <= p3_hit;
    p4_way_reg          <= p3_way;
    p4_alloc_ok_reg     <= p3_alloc_ok;
    p4_victim_ok_reg    <= p3_victim_ok;
    p4_rc_hit_reg       <= p3_rc_hit_reg;
    p4_rc_vic_reg       <= p3_rc_vic_reg;
    p4_hit_state_reg    <= p3_hit_state;
    p4_hit_presence_reg <= p3_hit_presence;
    p4_hit_fwd_reg      <= p3_hit_fwd;
    p4_r_in_p_reg       <= p3_r_in_p;
    p4_pr_empty_reg     <= p3_pr_empty;
    p4_lowest_bit_reg   <= p3_lowest_bit;
    p4_lowest_idx_reg   <= p3_lowest_idx;
    p4_fwd_other_reg    <= p3_fwd_other;
    p4_row_reg          <= p3_row_reg;
  end

  // ==========================================================================
  // P4: transition, write and result
  // ==========================================================================

  wire                     p4_wait_way;
  wire                     p4_wait_free;
  wire                     p4_wait_recall;
  wire                     p4_recall;
  wire                     p4_hold_way;
  wire                     p4_write_entry;
  wire [      ENTRY_W-1:0] p4_new_entry;
  wire                     p4_grant;
  wire                     p4_snp_valid;
  wire [`CVH_SNP_OP_W-1:0] p4_snp_op;
  wire [        CORES-1:0] p4_snp_targets;
  wire                     p4_fwd_valid;
  wire [       CORE_W-1:0] p4_fwd_core;
  wire                     p4_rd_now;
  wire                     p4_rd_nofwd;
  wire [              1:0] p4_reply;
  wire [`CVH_GSTATE_W-1:0] p4_gstate;
  wire                     p4_dirty;
  wire                     p4_need_ack;

  cvh_sf_xform #(
      .TAG_W(TAG_W)
  ) u_xform (
      .opcode      (p4_op_reg),
      .src         (p4_src_reg),
      .tag         (p4_tag_reg),
      .hit         (p4_hit_reg),
      .alloc_ok    (p4_alloc_ok_reg),
      .victim_ok   (p4_victim_ok_reg),
      .entry_ok    (rc_entry_ok),
      .recall_hit  (p4_rc_hit_reg),
      .uncorr      (p4_uncorr_reg || p4_park_reg),
      .hit_state   (p4_hit_state_reg),
      .hit_presence(p4_hit_presence_reg),
      .hit_fwd     (p4_hit_fwd_reg),
      .r_in_p      (p4_r_in_p_reg),
      .pr_empty    (p4_pr_empty_reg),
      .lowest_bit  (p4_lowest_bit_reg),
      .lowest_idx  (p4_lowest_idx_reg),
      .fwd_other   (p4_fwd_other_reg),
      .wait_way    (p4_wait_way),
      .wait_free   (p4_wait_free),
      .wait_recall (p4_wait_recall),
      .recall      (p4_recall),
      .hold_way    (p4_hold_way),
      .write_entry (p4_write_entry),
      .new_entry   (p4_new_entry),
      .grant       (p4_grant),
      .snp_valid   (p4_snp_valid),
      .snp_op      (p4_snp_op),
      .snp_targets (p4_snp_targets),
      .fwd_valid   (p4_fwd_valid),
      .fwd_core    (p4_fwd_core),
      .rd_now      (p4_rd_now),
      .rd_nofwd    (p4_rd_nofwd),
      .reply       (p4_reply),
      .gstate      (p4_gstate),
      .dirty       (p4_dirty),
      .need_ack    (p4_need_ack)
  );

  // A scrub pass only writes back a corrected row. A recovery pass ignores
  // the row it read.
  wire p4_read = p4_valid_reg && !p4_rcv_reg;
  wire p4_lookup = p4_read && !p4_scrub_reg;
  wire p4_write_new = !p4_scrub_reg && p4_write_entry;
  wire p4_blocked = p4_uncorr_reg || p4_park_reg;

  // Fast Grant
  assign fg_valid = p4_lookup && p4_grant;
  assign fg_trk   = p4_trk_reg;

  // Victim entry in the chosen way
  reg [ENTRY_W-1:0] p4_victim;
  integer v;
  always @* begin
    p4_victim = {ENTRY_W{1'b0}};
    for (v = 0; v < WAYS; v = v + 1) begin
      if (p4_way_reg == v[WAY_W-1:0]) begin
        p4_victim = p4_victim | p4_row_reg[v*CODE_W+:ENTRY_W];
      end
    end
  end

  // LA[2:0] of a line, rebuilt from the slice number and the fold of the rest
  function [2:0] line_low(input [LA_W-4:0] line);
    integer g;
    begin
      line_low = slice_id;
      for (g = 0; g < (LA_W - 3) / 3; g = g + 1) begin
        line_low = line_low ^ line[3*g+:3];
      end
    end
  endfunction

  wire [LA_W-4:0] p4_victim_line = {p4_victim[0+:TAG_W], p4_set_reg};

  assign recall_take = p4_lookup && p4_recall;

  // New entry into its way
  wire [CHECK_W-1:0] p4_new_check;

  cvh_secded_enc #(
      .DATA_W (ENTRY_W),
      .CHECK_W(CHECK_W)
  ) u_entry_enc (
      .data (p4_new_entry),
      .check(p4_new_check)
  );

  // Injection flips bits of the stored codeword after it has been coded
  wire              inj_flip;
  wire [  WAYS-1:0] inj_flip_way;
  wire [CODE_W-1:0] inj_flip_bits;

  cvh_inject #(
      .WORDS (WAYS),
      .CODE_W(CODE_W)
  ) u_inject (
      .clk         (clk),
      .rst_n       (rst_n),
      .inj_arm     (inj_arm),
      .inj_double  (inj_double),
      .inj_repeat  (inj_repeat),
      .inj_random  (inj_random),
      .inj_interval(inj_interval),
      .inj_bit     (inj_bit),
      .inj_word    (inj_word),
      .write_valid (wq_push_any),
      .flip_valid  (inj_flip),
      .flip_word   (inj_flip_way),
      .flip_bits   (inj_flip_bits),
      .inj_done    (inj_done)
  );

  // Row to write, before the injected flip
  wire [CODE_ROW_W-1:0] p4_write_row;

  genvar w;
  generate
    for (w = 0; w < WAYS; w = w + 1) begin : g_splice
      localparam [WAY_W-1:0] WAY = w;
      assign p4_write_row[w*CODE_W+:CODE_W] = p4_rcv_reg ? {CODE_W{1'b0}} :
          (p4_write_new && p4_way_reg == WAY) ? {p4_new_check, p4_new_entry} :
          p4_row_reg[w*CODE_W+:CODE_W];
      assign wq_data[w*CODE_W+:CODE_W] = p4_write_row[w*CODE_W+:CODE_W] ^
          ({CODE_W{inj_flip && inj_flip_way[w]}} & inj_flip_bits);
    end
  endgenerate

  // A row with an uncorrectable entry is left as found until its recovery
  // pass, so the error is seen again. A corrected row is written back even
  // when no entry changes. All zeros is a codeword of the entry code, which
  // makes the recovery row all-invalid without an encoder.
  assign wq_push_any = p4_valid_reg
                       && (p4_rcv_reg || (!p4_blocked && (p4_write_new || p4_corr_reg)));

  // ==========================================================================
  // Result
  // ==========================================================================

  always @(posedge clk) begin
    if (!rst_n) begin
      res_valid        <= 1'b0;
      res_wait_park    <= 1'b0;
      res_recall_valid <= 1'b0;
    end else begin
      res_valid        <= p4_lookup;
      res_wait_park    <= p4_lookup && p4_blocked;
      res_recall_valid <= recall_take;
    end
  end

  always @(posedge clk) begin
    res_trk         <= p4_trk_reg;
    res_wait_way    <= p4_wait_way;
    res_wait_free   <= p4_wait_free;
    res_wait_recall <= p4_wait_recall;
    res_wait_vic    <= p4_rc_vic_reg;
    res_hold_way    <= p4_hold_way;
    res_set         <= p4_set_reg;
    res_way         <= p4_way_reg;
    res_snp_valid   <= p4_snp_valid;
    res_snp_op      <= p4_snp_op;
    res_snp_targets <= p4_snp_targets;
    res_fwd_valid   <= p4_fwd_valid;
    res_fwd_core    <= p4_fwd_core;
    res_grant       <= !fg_valid ? GRANT_NONE : fg_ready ? GRANT_SENT : GRANT_LATER;
    res_rd_now      <= p4_rd_now;
    res_rd_nofwd    <= p4_rd_nofwd;
    res_reply       <= p4_reply;
    res_gstate      <= p4_gstate;
    res_dirty       <= p4_dirty;
    res_need_ack    <= p4_need_ack;
  end

  // Recalled entry, read only with res_recall_valid
  always @(posedge clk) begin
    res_recall_la       <= {p4_victim_line, line_low(p4_victim_line)};
    res_recall_state    <= p4_victim[TAG_W+:STATE_W];
    res_recall_presence <= p4_victim[TAG_W+STATE_W+:CORES];
  end

  // ==========================================================================
  // Error reports
  // ==========================================================================

  // Tags of the first corrected and the first uncorrectable entry. The tag of
  // an uncorrectable entry is reported as read.
  reg [TAG_W-1:0] p4_corr_tag;
  reg [TAG_W-1:0] p4_uncorr_tag;
  integer e;
  always @* begin
    p4_corr_tag   = {TAG_W{1'b0}};
    p4_uncorr_tag = {TAG_W{1'b0}};
    for (e = 0; e < WAYS; e = e + 1) begin
      if (p4_corr_way_reg == e[WAY_W-1:0]) begin
        p4_corr_tag = p4_row_reg[e*CODE_W+:TAG_W];
      end
      if (p4_uncorr_way_reg == e[WAY_W-1:0]) begin
        p4_uncorr_tag = p4_row_reg[e*CODE_W+:TAG_W];
      end
    end
  end

  reg                 err_corr_reg;
  reg                 err_uncorr_reg;
  reg                 err_scrub_reg;
  reg [    TRK_W-1:0] err_trk_reg;
  reg [    SET_W-1:0] err_set_reg;
  reg [ERR_CNT_W-1:0] err_corr_count_reg;
  reg [    WAY_W-1:0] err_corr_way_reg;
  reg [  CHECK_W-1:0] err_corr_syn_reg;
  reg [    TAG_W-1:0] err_corr_tag_reg;
  reg [ERR_CNT_W-1:0] err_uncorr_count_reg;
  reg [    WAY_W-1:0] err_uncorr_way_reg;
  reg [  CHECK_W-1:0] err_uncorr_syn_reg;
  reg [    TAG_W-1:0] err_uncorr_tag_reg;

  // A pass parked on a marked set finds entries that the marking pass has
  // already counted, corrected ones included, because the row is not written
  // back. Its recovery trigger is kept and is ignored by the sequencer.
  always @(posedge clk) begin
    if (!rst_n) begin
      err_corr_reg   <= 1'b0;
      err_uncorr_reg <= 1'b0;
      recover_valid  <= 1'b0;
    end else begin
      err_corr_reg   <= p4_read && p4_corr_reg && !p4_park_reg;
      err_uncorr_reg <= p4_read && p4_uncorr_reg && !p4_park_reg;
      recover_valid  <= p4_read && p4_uncorr_reg;
    end
  end

  always @(posedge clk) begin
    err_scrub_reg        <= p4_scrub_reg;
    err_trk_reg          <= p4_trk_reg;
    err_set_reg          <= p4_set_reg;
    err_corr_count_reg   <= p4_corr_count_reg;
    err_corr_way_reg     <= p4_corr_way_reg;
    err_corr_syn_reg     <= p4_corr_syn_reg;
    err_corr_tag_reg     <= p4_corr_tag;
    err_uncorr_count_reg <= p4_uncorr_count_reg;
    err_uncorr_way_reg   <= p4_uncorr_way_reg;
    err_uncorr_syn_reg   <= p4_uncorr_syn_reg;
    err_uncorr_tag_reg   <= p4_uncorr_tag;
    recover_set          <= p4_set_reg;
  end

  // One report per class. A pass names its tracker, whose htid has the top
  // bit clear, and a scrub read names none.
  function [ERR_W-1:0] report(input [`CVH_ERR_CLASS_W-1:0] class_code, input [ERR_CNT_W-1:0] count,
                              input [CHECK_W-1:0] syndrome, input [WAY_W-1:0] way,
                              input [TAG_W-1:0] tag);
    reg [LA_W-4:0] line;
    begin
      line = {tag, err_set_reg};
      report = {ERR_W{1'b0}};
      report[`CVH_ERR_REP_VALID] = 1'b1;
      report[`CVH_ERR_REP_CLASS] = class_code;
      report[`CVH_ERR_REP_COUNT] = count;
      report[`CVH_ERR_REP_UNIT] = err_scrub_reg ? `CVH_ERR_UNIT_SCRUBBER : `CVH_ERR_UNIT_SF_PASS;
      report[`CVH_ERR_REP_SYNDROME] = syndrome;
      report[`CVH_ERR_REP_HTID] = {`CVH_HTID_TRK, {(`CVH_TRK_W - TRK_W) {1'b0}}, err_trk_reg};
      report[`CVH_ERR_REP_HTID_VALID] = !err_scrub_reg;
      report[`CVH_ERR_REP_WAY] = way;
      report[`CVH_ERR_REP_LA] = {line, line_low(line)};
    end
  endfunction

  wire [ERR_W-1:0] err_corr_report = report(
      `CVH_ERR_CLASS_SF_CORR,
      err_corr_count_reg,
      err_corr_syn_reg,
      err_corr_way_reg,
      err_corr_tag_reg
  );
  wire [ERR_W-1:0] err_uncorr_report = report(
      `CVH_ERR_CLASS_SF_UNCORR,
      err_uncorr_count_reg,
      err_uncorr_syn_reg,
      err_uncorr_way_reg,
      err_uncorr_tag_reg
  );

  // A set that the sequencer could not record is found again, so the read
  // that found it counts nothing, and a scrubbed set is read again
  assign scrub_again = rcv_drop && err_scrub_reg;

  assign err_reports = {
    {ERR_W{err_uncorr_reg && err_scrub_reg && !rcv_drop}} & err_uncorr_report,
    {ERR_W{err_corr_reg && err_scrub_reg && !rcv_drop}} & err_corr_report,
    {ERR_W{err_uncorr_reg && !err_scrub_reg && !rcv_drop}} & err_uncorr_report,
    {ERR_W{err_corr_reg && !err_scrub_reg && !rcv_drop}} & err_corr_report
  };

endmodule
