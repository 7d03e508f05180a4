// ============================================================================
// cvh_sf.v
// Snoop-filter lookup pipeline
// ============================================================================
`include "cvh_defs.vh"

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

    // Busy-way query
    output wire [$clog2(SF_SETS)-1:0] bw_set,
    input  wire [               11:0] bw_ways,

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

    // Error reports
    output reg                       err_corr_valid,
    output reg                       err_uncorr_valid,
    output reg [$clog2(SF_SETS)-1:0] err_set,

    // Set recovery
    input  wire [                  1:0] rcv_park_valid,
    input  wire [2*$clog2(SF_SETS)-1:0] rcv_park_set,
    output reg                          res_wait_park,
    input  wire                         rcv_row_req,
    input  wire [  $clog2(SF_SETS)-1:0] rcv_row_set,
    output wire                         rcv_row_done,

    // Busy-way query: tracker of the pass, and every way counted as busy
    output wire [$clog2(TRACKERS)-1:0] bw_trk,
    input  wire                        bw_full
);

  // ==========================================================================
  // Sizes
  // ==========================================================================

  `include "cvh_secded_w.vh"

  localparam TRK_W = $clog2(TRACKERS);
  localparam SET_W = $clog2(SF_SETS);
  localparam BANKS = 4;
  localparam BANK_W = 2;
  localparam ROWS = SF_SETS / BANKS;
  localparam ROW_W = SET_W - BANK_W;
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

  // P0 keeps at most four rows of a bank queued or in P1 to P4, which lets a
  // bank take a pass on most cycles. A bank drains in every cycle it is not
  // read, so no more than two of those rows are ever waiting at once.
  localparam WRITE_BUDGET = 4;
  localparam QUEUE_DEPTH = 2;
  localparam CNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam BUDGET_W = $clog2(QUEUE_DEPTH + 4 + 1);

  localparam [1:0] GRANT_NONE = 2'd0;
  localparam [1:0] GRANT_SENT = 2'd1;
  localparam [1:0] GRANT_LATER = 2'd2;

  // ==========================================================================
  // Initialization
  // ==========================================================================

  wire             init_active;
  wire [ROW_W-1:0] init_row;

  cvh_sf_init #(
      .ROWS(ROWS)
  ) u_init (
      .clk   (clk),
      .rst_n (rst_n),
      .active(init_active),
      .row   (init_row),
      .done  (init_done)
  );

  // All-invalid row with valid check bits
  wire [CODE_ROW_W-1:0] init_data;

  cvh_sf_enc #(
      .ENTRIES(WAYS),
      .DATA_W (ENTRY_W),
      .CHECK_W(CHECK_W)
  ) u_init_enc (
      .data({DATA_ROW_W{1'b0}}),
      .code(init_data)
  );

  // ==========================================================================
  // Stage registers
  // ==========================================================================

  // Pass in P1
  reg                   p1_valid_reg;
  reg  [     TRK_W-1:0] p1_trk_reg;
  reg  [      OP_W-1:0] p1_op_reg;
  reg  [    CORE_W-1:0] p1_src_reg;
  reg  [     SET_W-1:0] p1_set_reg;
  reg  [     TAG_W-1:0] p1_tag_reg;

  // Pass in P2
  reg                   p2_valid_reg;
  reg  [     TRK_W-1:0] p2_trk_reg;
  reg  [      OP_W-1:0] p2_op_reg;
  reg  [    CORE_W-1:0] p2_src_reg;
  reg  [     SET_W-1:0] p2_set_reg;
  reg  [     TAG_W-1:0] p2_tag_reg;
  reg                   p2_byp_reg;
  reg  [CODE_ROW_W-1:0] p2_byp_row_reg;

  // Pass in P3
  reg                   p3_valid_reg;
  reg  [     TRK_W-1:0] p3_trk_reg;
  reg  [      OP_W-1:0] p3_op_reg;
  reg  [    CORE_W-1:0] p3_src_reg;
  reg  [     SET_W-1:0] p3_set_reg;
  reg  [     TAG_W-1:0] p3_tag_reg;
  reg                   p3_corr_reg;
  reg                   p3_uncorr_reg;
  reg  [      WAYS-1:0] p3_busy_reg;
  reg                   p3_rc_hit_reg;
  reg  [     VIC_W-1:0] p3_rc_vic_reg;
  reg  [DATA_ROW_W-1:0] p3_row_reg;

  // Pass in P4
  reg                   p4_valid_reg;
  reg  [     TRK_W-1:0] p4_trk_reg;
  reg  [      OP_W-1:0] p4_op_reg;
  reg  [    CORE_W-1:0] p4_src_reg;
  reg  [     SET_W-1:0] p4_set_reg;
  reg  [     TAG_W-1:0] p4_tag_reg;
  reg                   p4_corr_reg;
  reg                   p4_uncorr_reg;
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

  // Rows per bank that are queued or will be queued by a pass in P1 to P4
  wire    [BANKS*CNT_W-1:0] queue_count;
  reg     [   BUDGET_W-1:0] bank_writes;
  reg     [      BANKS-1:0] bank_room;
  integer                   b;
  always @* begin
    bank_writes = {BUDGET_W{1'b0}};
    for (b = 0; b < BANKS; b = b + 1) begin
      bank_writes = {{(BUDGET_W - CNT_W) {1'b0}}, queue_count[b*CNT_W+:CNT_W]}
          + {{(BUDGET_W - 1) {1'b0}}, p1_valid_reg && p1_set_reg[BANK_W-1:0] == b[BANK_W-1:0]}
          + {{(BUDGET_W - 1) {1'b0}}, p2_valid_reg && p2_set_reg[BANK_W-1:0] == b[BANK_W-1:0]}
          + {{(BUDGET_W - 1) {1'b0}}, p3_valid_reg && p3_set_reg[BANK_W-1:0] == b[BANK_W-1:0]}
          + {{(BUDGET_W - 1) {1'b0}}, p4_valid_reg && p4_set_reg[BANK_W-1:0] == b[BANK_W-1:0]};
      bank_room[b] = (bank_writes < WRITE_BUDGET);
    end
  end

  // Replays go first because they are older. A new candidate that is passed
  // over becomes a pending lookup and is replayed later.
  wire rep_go = init_done && !rcv_row_req && rep_valid && !pass_on_set(rep_set) && bank_room[rep_bank];
  wire new_go = init_done && !rcv_row_req && new_valid && !pass_on_set(new_set) && bank_room[new_bank];

  assign rep_ready = rep_go;
  assign new_ready = new_go && !rep_go;

  always @(posedge clk) begin
    if (!rst_n) begin
      p1_valid_reg <= 1'b0;
      p1_trk_reg   <= {TRK_W{1'b0}};
      p1_op_reg    <= {OP_W{1'b0}};
      p1_src_reg   <= {CORE_W{1'b0}};
      p1_set_reg   <= {SET_W{1'b0}};
      p1_tag_reg   <= {TAG_W{1'b0}};
    end else begin
      p1_valid_reg <= rep_go || new_go;
      if (rep_go) begin
        p1_trk_reg <= rep_trk;
        p1_op_reg  <= rep_opcode;
        p1_src_reg <= rep_src;
        p1_set_reg <= rep_set;
        p1_tag_reg <= rep_la_used[TAG_LSB+:TAG_W];
      end else begin
        p1_trk_reg <= new_trk;
        p1_op_reg  <= new_opcode;
        p1_src_reg <= new_src;
        p1_set_reg <= new_set;
        p1_tag_reg <= new_la_used[TAG_LSB+:TAG_W];
      end
    end
  end

  // ==========================================================================
  // Set recovery
  // ==========================================================================

  // A pass on a marked set writes nothing and parks its tracker. The mark is
  // compared in P3, which a pass of the set reaches only after the pass that
  // found the error has left P4 and the mark has been set.
  reg  p4_park_reg;
  wire p3_marked = (rcv_park_valid[0] && p3_set_reg == rcv_park_set[0+:SET_W])
                   || (rcv_park_valid[1] && p3_set_reg == rcv_park_set[SET_W+:SET_W]);

  always @(posedge clk) begin
    if (!rst_n) begin
      p4_park_reg   <= 1'b0;
      res_wait_park <= 1'b0;
    end else begin
      p4_park_reg   <= p3_valid_reg && p3_marked;
      res_wait_park <= p4_valid_reg && (p4_uncorr_reg || p4_park_reg);
    end
  end

  // The all-invalid row goes into the bank queue once P0 has held back new
  // passes and the pipeline is empty, so it queues behind every older write
  // of the set and later reads take it from the bypass.
  wire [BANK_W-1:0] rcv_bank = rcv_row_set[BANK_W-1:0];
  wire              pipe_empty = !p1_valid_reg && !p2_valid_reg && !p3_valid_reg && !p4_valid_reg;
  wire [ CNT_W-1:0] rcv_count = queue_count[rcv_bank*CNT_W+:CNT_W];
  wire              rcv_push_any = rcv_row_req && pipe_empty && !init_active
                                   && (rcv_count < QUEUE_DEPTH[CNT_W-1:0]);
  wire [BANKS-1:0]  rcv_push = {{(BANKS - 1) {1'b0}}, rcv_push_any} << rcv_bank;

  assign rcv_row_done = rcv_push_any;
  assign bw_trk       = p1_trk_reg;

  // ==========================================================================
  // Banks
  // ==========================================================================

  wire [          BANK_W-1:0] p1_bank = p1_set_reg[BANK_W-1:0];
  wire [          BANK_W-1:0] p2_bank = p2_set_reg[BANK_W-1:0];
  wire [          BANK_W-1:0] p4_bank = p4_set_reg[BANK_W-1:0];

  wire [      CODE_ROW_W-1:0] wq_data;
  wire                        wq_push_any;
  wire [           BANKS-1:0] wq_push;
  // Drains are observed by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire [           BANKS-1:0] wq_drain;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [           BANKS-1:0] bank_byp_hit;
  wire [BANKS*CODE_ROW_W-1:0] bank_byp_data;
  wire [BANKS*CODE_ROW_W-1:0] bank_rd_data;

  genvar k;
  generate
    for (k = 0; k < BANKS; k = k + 1) begin : g_bank
      localparam [BANK_W-1:0] BANK = k;

      assign wq_push[k] = wq_push_any && p4_bank == BANK;

      cvh_sf_bank #(
          .ROWS (ROWS),
          .WIDTH(CODE_ROW_W),
          .DEPTH(QUEUE_DEPTH)
      ) u_bank (
          .clk        (clk),
          .rst_n      (rst_n),
          .init_active(init_active),
          .init_row   (init_row),
          .init_data  (init_data),
          .rd_en      (p1_valid_reg && p1_bank == BANK),
          .rd_row     (p1_set_reg[SET_W-1:BANK_W]),
          .rd_data    (bank_rd_data[k*CODE_ROW_W+:CODE_ROW_W]),
          .byp_hit    (bank_byp_hit[k]),
          .byp_data   (bank_byp_data[k*CODE_ROW_W+:CODE_ROW_W]),
          .push       (wq_push[k] || rcv_push[k]),
          .push_row   (rcv_push_any ? rcv_row_set[SET_W-1:BANK_W] : p4_set_reg[SET_W-1:BANK_W]),
          .push_data  (rcv_push_any ? init_data : wq_data),
          .drain      (wq_drain[k]),
          .count      (queue_count[k*CNT_W+:CNT_W])
      );
    end
  endgenerate

  // ==========================================================================
  // P1: RAM read or queued row
  // ==========================================================================

  assign bw_set        = p1_set_reg;
  assign rc_query_line = {p1_tag_reg, p1_set_reg};

  reg                  p1_byp;
  reg [CODE_ROW_W-1:0] p1_byp_row;
  always @* begin
    case (p1_bank)
      2'd0: begin
        p1_byp     = bank_byp_hit[0];
        p1_byp_row = bank_byp_data[0*CODE_ROW_W+:CODE_ROW_W];
      end
      2'd1: begin
        p1_byp     = bank_byp_hit[1];
        p1_byp_row = bank_byp_data[1*CODE_ROW_W+:CODE_ROW_W];
      end
      2'd2: begin
        p1_byp     = bank_byp_hit[2];
        p1_byp_row = bank_byp_data[2*CODE_ROW_W+:CODE_ROW_W];
      end
      default: begin
        p1_byp     = bank_byp_hit[3];
        p1_byp_row = bank_byp_data[3*CODE_ROW_W+:CODE_ROW_W];
      end
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      p2_valid_reg <= 1'b0;
      p2_trk_reg   <= {TRK_W{1'b0}};
      p2_op_reg    <= {OP_W{1'b0}};
      p2_src_reg   <= {CORE_W{1'b0}};
      p2_set_reg   <= {SET_W{1'b0}};
      p2_tag_reg   <= {TAG_W{1'b0}};
      p2_byp_reg   <= 1'b0;
    end else begin
      p2_valid_reg <= p1_valid_reg;
      p2_trk_reg   <= p1_trk_reg;
      p2_op_reg    <= p1_op_reg;
      p2_src_reg   <= p1_src_reg;
      p2_set_reg   <= p1_set_reg;
      p2_tag_reg   <= p1_tag_reg;
      p2_byp_reg   <= p1_byp;
    end
  end

  always @(posedge clk) begin
    p2_byp_row_reg <= p1_byp_row;
  end

  // ==========================================================================
  // P2: decode and correction
  // ==========================================================================

  reg [CODE_ROW_W-1:0] p2_ram_row;
  always @* begin
    case (p2_bank)
      2'd0:    p2_ram_row = bank_rd_data[0*CODE_ROW_W+:CODE_ROW_W];
      2'd1:    p2_ram_row = bank_rd_data[1*CODE_ROW_W+:CODE_ROW_W];
      2'd2:    p2_ram_row = bank_rd_data[2*CODE_ROW_W+:CODE_ROW_W];
      default: p2_ram_row = bank_rd_data[3*CODE_ROW_W+:CODE_ROW_W];
    endcase
  end

  wire [CODE_ROW_W-1:0] p2_code_row = p2_byp_reg ? p2_byp_row_reg : p2_ram_row;
  wire [DATA_ROW_W-1:0] p2_data_row;
  wire [      WAYS-1:0] p2_corr;
  wire [      WAYS-1:0] p2_uncorr;

  cvh_sf_dec #(
      .ENTRIES(WAYS),
      .DATA_W (ENTRY_W),
      .CHECK_W(CHECK_W)
  ) u_dec (
      .code      (p2_code_row),
      .data      (p2_data_row),
      .err_corr  (p2_corr),
      .err_uncorr(p2_uncorr)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      p3_valid_reg  <= 1'b0;
      p3_trk_reg    <= {TRK_W{1'b0}};
      p3_op_reg     <= {OP_W{1'b0}};
      p3_src_reg    <= {CORE_W{1'b0}};
      p3_set_reg    <= {SET_W{1'b0}};
      p3_tag_reg    <= {TAG_W{1'b0}};
      p3_corr_reg   <= 1'b0;
      p3_uncorr_reg <= 1'b0;
      p3_busy_reg   <= {WAYS{1'b0}};
      p3_rc_hit_reg <= 1'b0;
      p3_rc_vic_reg <= {VIC_W{1'b0}};
    end else begin
      p3_valid_reg  <= p2_valid_reg;
      p3_trk_reg    <= p2_trk_reg;
      p3_op_reg     <= p2_op_reg;
      p3_src_reg    <= p2_src_reg;
      p3_set_reg    <= p2_set_reg;
      p3_tag_reg    <= p2_tag_reg;
      p3_corr_reg   <= p2_valid_reg && |p2_corr;
      p3_uncorr_reg <= p2_valid_reg && |p2_uncorr;
      p3_busy_reg   <= bw_ways | {WAYS{bw_full}};
      p3_rc_hit_reg <= rc_query_hit;
      p3_rc_vic_reg <= rc_query_vic;
    end
  end

  always @(posedge clk) begin
    p3_row_reg <= p2_data_row;
  end

  // ==========================================================================
  // P3: tag compare and way choice
  // ==========================================================================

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
      .row         (p3_row_reg),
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

  // Corrected row, coded again for the write
  wire [CODE_ROW_W-1:0] p3_code_row;

  cvh_sf_enc #(
      .ENTRIES(WAYS),
      .DATA_W (ENTRY_W),
      .CHECK_W(CHECK_W)
  ) u_row_enc (
      .data(p3_row_reg),
      .code(p3_code_row)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      p4_valid_reg        <= 1'b0;
      p4_trk_reg          <= {TRK_W{1'b0}};
      p4_op_reg           <= {OP_W{1'b0}};
      p4_src_reg          <= {CORE_W{1'b0}};
      p4_set_reg          <= {SET_W{1'b0}};
      p4_tag_reg          <= {TAG_W{1'b0}};
      p4_corr_reg         <= 1'b0;
      p4_uncorr_reg       <= 1'b0;
      p4_hit_reg          <= 1'b0;
      p4_way_reg          <= {WAY_W{1'b0}};
      p4_alloc_ok_reg     <= 1'b0;
      p4_victim_ok_reg    <= 1'b0;
      p4_rc_hit_reg       <= 1'b0;
      p4_rc_vic_reg       <= {VIC_W{1'b0}};
      p4_hit_state_reg    <= `CVH_SF_I;
      p4_hit_presence_reg <= {CORES{1'b0}};
      p4_hit_fwd_reg      <= {CORE_W{1'b0}};
      p4_r_in_p_reg       <= 1'b0;
      p4_pr_empty_reg     <= 1'b0;
      p4_lowest_bit_reg   <= {CORES{1'b0}};
      p4_lowest_idx_reg   <= {CORE_W{1'b0}};
      p4_fwd_other_reg    <= 1'b0;
    end else begin
      p4_valid_reg        <= p3_valid_reg;
      p4_trk_reg          <= p3_trk_reg;
      p4_op_reg           <= p3_op_reg;
      p4_src_reg          <= p3_src_reg;
      p4_set_reg          <= p3_set_reg;
      p4_tag_reg          <= p3_tag_reg;
      p4_corr_reg         <= p3_corr_reg;
      p4_uncorr_reg       <= p3_uncorr_reg;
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
    end
  end

  always @(posedge clk) begin
    p4_row_reg <= p3_code_row;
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

  // Fast Grant
  assign fg_valid = p4_valid_reg && p4_grant;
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

  // Victim line, with LA[2:0] rebuilt from the slice number and the fold
  wire    [LA_W-4:0] p4_victim_line = {p4_victim[0+:TAG_W], p4_set_reg};
  reg     [     2:0] p4_victim_fold;
  integer            g;
  always @* begin
    p4_victim_fold = 3'd0;
    for (g = 0; g < (LA_W - 3) / 3; g = g + 1) begin
      p4_victim_fold = p4_victim_fold ^ p4_victim_line[3*g+:3];
    end
  end

  assign recall_take = p4_valid_reg && p4_recall;

  // New entry into its way
  wire [CHECK_W-1:0] p4_new_check;

  cvh_secded_enc #(
      .DATA_W (ENTRY_W),
      .CHECK_W(CHECK_W)
  ) u_entry_enc (
      .data (p4_new_entry),
      .check(p4_new_check)
  );

  genvar w;
  generate
    for (w = 0; w < WAYS; w = w + 1) begin : g_splice
      localparam [WAY_W-1:0] WAY = w;
      assign wq_data[w*CODE_W+:CODE_W] = (p4_write_entry && p4_way_reg == WAY) ?
          {p4_new_check, p4_new_entry} : p4_row_reg[w*CODE_W+:CODE_W];
    end
  endgenerate

  // A row with an uncorrectable entry is left as found, so the error is seen
  // again. A corrected row is written back even when no entry changes.
  assign wq_push_any = p4_valid_reg && !p4_uncorr_reg && !p4_park_reg && (p4_write_entry || p4_corr_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      res_valid        <= 1'b0;
      res_trk          <= {TRK_W{1'b0}};
      res_wait_way     <= 1'b0;
      res_wait_free    <= 1'b0;
      res_wait_recall  <= 1'b0;
      res_wait_vic     <= {VIC_W{1'b0}};
      res_hold_way     <= 1'b0;
      res_set          <= {SET_W{1'b0}};
      res_way          <= {WAY_W{1'b0}};
      res_snp_valid    <= 1'b0;
      res_snp_op       <= {`CVH_SNP_OP_W{1'b0}};
      res_snp_targets  <= {CORES{1'b0}};
      res_fwd_valid    <= 1'b0;
      res_fwd_core     <= {CORE_W{1'b0}};
      res_grant        <= GRANT_NONE;
      res_rd_now       <= 1'b0;
      res_rd_nofwd     <= 1'b0;
      res_reply        <= 2'd0;
      res_gstate       <= `CVH_GSTATE_I;
      res_dirty        <= 1'b0;
      res_need_ack     <= 1'b0;
      res_recall_valid <= 1'b0;
      err_corr_valid   <= 1'b0;
      err_uncorr_valid <= 1'b0;
      err_set          <= {SET_W{1'b0}};
    end else begin
      res_valid        <= p4_valid_reg;
      res_trk          <= p4_trk_reg;
      res_wait_way     <= p4_wait_way;
      res_wait_free    <= p4_wait_free;
      res_wait_recall  <= p4_wait_recall;
      res_wait_vic     <= p4_rc_vic_reg;
      res_hold_way     <= p4_hold_way;
      res_set          <= p4_set_reg;
      res_way          <= p4_way_reg;
      res_snp_valid    <= p4_snp_valid;
      res_snp_op       <= p4_snp_op;
      res_snp_targets  <= p4_snp_targets;
      res_fwd_valid    <= p4_fwd_valid;
      res_fwd_core     <= p4_fwd_core;
      res_grant        <= !fg_valid ? GRANT_NONE : fg_ready ? GRANT_SENT : GRANT_LATER;
      res_rd_now       <= p4_rd_now;
      res_rd_nofwd     <= p4_rd_nofwd;
      res_reply        <= p4_reply;
      res_gstate       <= p4_gstate;
      res_dirty        <= p4_dirty;
      res_need_ack     <= p4_need_ack;
      res_recall_valid <= recall_take;
      err_corr_valid   <= p4_valid_reg && p4_corr_reg;
      err_uncorr_valid <= p4_valid_reg && p4_uncorr_reg;
      err_set          <= p4_set_reg;
    end
  end

  // Recalled entry, read only with res_recall_valid
  always @(posedge clk) begin
    res_recall_la       <= {p4_victim_line, slice_id ^ p4_victim_fold};
    res_recall_state    <= p4_victim[TAG_W+:STATE_W];
    res_recall_presence <= p4_victim[TAG_W+STATE_W+:CORES];
  end

endmodule
