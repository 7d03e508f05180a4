// ============================================================================
// cvh_sf_prop.sv
// Formal properties of the snoop-filter pipeline and banks
// ============================================================================
`include "cvh_defs.vh"
`include "cvh_regs.vh"

module cvh_sf_prop #(
    parameter SF_SETS    = 4,
    parameter TRACKERS   = 8,
    parameter USED_CORES = `CVH_CORES,
    parameter USED_SETS  = SF_SETS,
    parameter USED_TAG_W = `CVH_LA_W - 3 - $clog2(SF_SETS)
) (
    input logic clk,
    input logic rst_n,

    // Tracker
    input logic                        new_valid,
    input logic [$clog2(TRACKERS)-1:0] new_trk,
    input logic [   `CVH_REQ_OP_W-1:0] new_opcode,
    input logic [       `CVH_LA_W-1:0] new_la,
    input logic [     `CVH_CORE_W-1:0] new_src,
    input logic                        rep_valid,
    input logic [$clog2(TRACKERS)-1:0] rep_trk,
    input logic [   `CVH_REQ_OP_W-1:0] rep_opcode,
    input logic [       `CVH_LA_W-1:0] rep_la,
    input logic [     `CVH_CORE_W-1:0] rep_src,
    input logic [                11:0] bw_ways,
    input logic                        bw_full,
    input logic                        fg_ready,

    // Victim unit
    input logic                  rc_query_hit,
    input logic [`CVH_VIC_W-1:0] rc_query_vic,
    input logic                  rc_entry_ok,

    // Registers
    input logic [          `CVH_SLICE_W-1:0] slice_id,
    input logic                              scrub_en,
    input logic [`CVH_SCRUB_RATE_RATE_W-1:0] scrub_rate,

    // Set recovery
    input logic                         rcv_drop,
    input logic [                  1:0] rcv_park_valid,
    input logic [2*$clog2(SF_SETS)-1:0] rcv_park_set,
    input logic                         rcv_row_req,
    input logic [  $clog2(SF_SETS)-1:0] rcv_row_set
);

  localparam SET_W = $clog2(SF_SETS);
  localparam TRK_W = $clog2(TRACKERS);
  localparam WAYS = 12;
  localparam CORES = `CVH_CORES;
  localparam CORE_W = `CVH_CORE_W;
  localparam STATE_W = `CVH_STATE_W;
  localparam TAG_W = `CVH_LA_W - 3 - SET_W;
  localparam ENTRY_W = CORE_W + CORES + STATE_W + TAG_W;
  localparam CODE_W = `CVH_SF_ROW_W(SF_SETS) / WAYS;
  localparam ROW_W = `CVH_SF_ROW_W(SF_SETS);
  localparam SLOTS = `CVH_SF_SLOTS;
  localparam ADDR_W = `CVH_SF_ROW_ADDR_W(SF_SETS / `CVH_SF_BANKS);

  // ==========================================================================
  // Pipeline and banks
  // ==========================================================================

  wire                                             init_done;
  wire                                             init_active;
  wire [                               ADDR_W-1:0] init_row;
  wire                                             row_rd_valid;
  wire [                                SET_W-1:0] row_rd_set;
  wire [                                ROW_W-1:0] row_rd_data;
  wire                                             row_wr_valid;
  wire [                                SET_W-1:0] row_wr_set;
  wire [                                ROW_W-1:0] row_wr_data;
  wire [`CVH_SF_BANKS*$clog2(`CVH_SF_SLOTS+1)-1:0] queue_count;

  // Lookup result
  wire                                             res_valid;
  wire                                             res_wait_way;
  wire                                             res_wait_free;
  wire                                             res_wait_park;
  wire                                             res_wait_recall;
  wire                                             res_snp_valid;
  wire [                        `CVH_SNP_OP_W-1:0] res_snp_op;
  wire                                             res_fwd_valid;
  wire                                             res_rd_now;
  wire [                                      1:0] res_reply;
  wire                                             res_need_ack;

  // Outputs that no property reads
  /* verilator lint_off UNUSEDSIGNAL */
  wire                                             new_ready;
  wire                                             rep_ready;
  wire [                                SET_W-1:0] bw_set;
  wire [                                TRK_W-1:0] bw_trk;
  wire [                            `CVH_LA_W-4:0] rc_query_line;
  wire                                             recall_take;
  wire [                                TRK_W-1:0] res_trk;
  wire [                           `CVH_VIC_W-1:0] res_wait_vic;
  wire                                             res_hold_way;
  wire [                                SET_W-1:0] res_set;
  wire [                                      3:0] res_way;
  wire [                           `CVH_CORES-1:0] res_snp_targets;
  wire [                          `CVH_CORE_W-1:0] res_fwd_core;
  wire [                                      1:0] res_grant;
  wire [                        `CVH_GSTATE_W-1:0] res_gstate;
  wire                                             res_rd_nofwd;
  wire                                             res_dirty;
  wire                                             res_recall_valid;
  wire [                            `CVH_LA_W-1:0] res_recall_la;
  wire [                         `CVH_STATE_W-1:0] res_recall_state;
  wire [                           `CVH_CORES-1:0] res_recall_presence;
  wire                                             fg_valid;
  wire [                                TRK_W-1:0] fg_trk;
  wire                                             inj_done;
  wire [                     4*`CVH_ERR_REP_W-1:0] err_reports;
  wire                                             recover_valid;
  wire [                                SET_W-1:0] recover_set;
  wire                                             rcv_row_done;
  /* verilator lint_on UNUSEDSIGNAL */

  // Injection is held off. A flipped bit would reach the rows only through
  // the decoder, which the proof replaces by a pass-through.
  cvh_sf #(
      .SF_SETS (SF_SETS),
      .TRACKERS(TRACKERS)
  ) u_sf (
      .clk                (clk),
      .rst_n              (rst_n),
      .slice_id           (slice_id),
      .init_done          (init_done),
      .new_valid          (new_valid),
      .new_ready          (new_ready),
      .new_trk            (new_trk),
      .new_opcode         (new_opcode),
      .new_la             (new_la),
      .new_src            (new_src),
      .rep_valid          (rep_valid),
      .rep_ready          (rep_ready),
      .rep_trk            (rep_trk),
      .rep_opcode         (rep_opcode),
      .rep_la             (rep_la),
      .rep_src            (rep_src),
      .bw_set             (bw_set),
      .bw_trk             (bw_trk),
      .bw_ways            (bw_ways),
      .bw_full            (bw_full),
      .rc_query_line      (rc_query_line),
      .rc_query_hit       (rc_query_hit),
      .rc_query_vic       (rc_query_vic),
      .rc_entry_ok        (rc_entry_ok),
      .recall_take        (recall_take),
      .res_valid          (res_valid),
      .res_trk            (res_trk),
      .res_wait_way       (res_wait_way),
      .res_wait_free      (res_wait_free),
      .res_wait_park      (res_wait_park),
      .res_wait_recall    (res_wait_recall),
      .res_wait_vic       (res_wait_vic),
      .res_hold_way       (res_hold_way),
      .res_set            (res_set),
      .res_way            (res_way),
      .res_snp_valid      (res_snp_valid),
      .res_snp_op         (res_snp_op),
      .res_snp_targets    (res_snp_targets),
      .res_fwd_valid      (res_fwd_valid),
      .res_fwd_core       (res_fwd_core),
      .res_grant          (res_grant),
      .res_rd_now         (res_rd_now),
      .res_rd_nofwd       (res_rd_nofwd),
      .res_reply          (res_reply),
      .res_gstate         (res_gstate),
      .res_dirty          (res_dirty),
      .res_need_ack       (res_need_ack),
      .res_recall_valid   (res_recall_valid),
      .res_recall_la      (res_recall_la),
      .res_recall_state   (res_recall_state),
      .res_recall_presence(res_recall_presence),
      .fg_valid           (fg_valid),
      .fg_trk             (fg_trk),
      .fg_ready           (fg_ready),
      .scrub_en           (scrub_en),
      .scrub_rate         (scrub_rate),
      .inj_arm            (1'b0),
      .inj_double         (1'b0),
      .inj_repeat         (1'b0),
      .inj_random         (1'b0),
      .inj_interval       ('0),
      .inj_bit            ('0),
      .inj_word           ('0),
      .inj_done           (inj_done),
      .err_reports        (err_reports),
      .recover_valid      (recover_valid),
      .recover_set        (recover_set),
      .rcv_drop           (rcv_drop),
      .rcv_park_valid     (rcv_park_valid),
      .rcv_park_set       (rcv_park_set),
      .rcv_row_req        (rcv_row_req),
      .rcv_row_set        (rcv_row_set),
      .rcv_row_done       (rcv_row_done),
      .init_active        (init_active),
      .init_row           (init_row),
      .row_rd_valid       (row_rd_valid),
      .row_rd_set         (row_rd_set),
      .row_rd_data        (row_rd_data),
      .row_wr_valid       (row_wr_valid),
      .row_wr_set         (row_wr_set),
      .row_wr_data        (row_wr_data),
      .queue_count        (queue_count)
  );

  cvh_sf_store #(
      .SF_SETS(SF_SETS)
  ) u_store (
      .clk        (clk),
      .rst_n      (rst_n),
      .init_active(init_active),
      .init_row   (init_row),
      .rd_valid   (row_rd_valid),
      .rd_set     (row_rd_set),
      .rd_data    (row_rd_data),
      .wr_valid   (row_wr_valid),
      .wr_set     (row_wr_set),
      .wr_data    (row_wr_data),
      .queue_count(queue_count)
  );

  // ==========================================================================
  // Row checks
  // ==========================================================================

  function automatic logic [STATE_W-1:0] entry_state(input logic [ROW_W-1:0] row, input int way);
    return row[way*CODE_W+TAG_W+:STATE_W];
  endfunction

  function automatic logic [TAG_W-1:0] entry_tag(input logic [ROW_W-1:0] row, input int way);
    return row[way*CODE_W+:TAG_W];
  endfunction

  function automatic logic [CORES-1:0] entry_presence(input logic [ROW_W-1:0] row, input int way);
    return row[way*CODE_W+TAG_W+STATE_W+:CORES];
  endfunction

  // A U entry that records no core or more than one
  function automatic logic u_shared(input logic [ROW_W-1:0] row);
    logic [CORES-1:0] presence;
    u_shared = 1'b0;
    for (int way = 0; way < WAYS; way++) begin
      presence = entry_presence(row, way);
      if (entry_state(
              row, way
          ) ==
          `CVH_SF_U
          && (presence == '0 || (presence & (presence - CORES'(1))) != '0)) begin
        u_shared = 1'b1;
      end
    end
  endfunction

  // One line in two valid ways
  function automatic logic line_twice(input logic [ROW_W-1:0] row);
    line_twice = 1'b0;
    for (int way = 0; way < WAYS; way++) begin
      for (int other = way + 1; other < WAYS; other++) begin
        if (entry_state(
                row, way
            ) != `CVH_SF_I && entry_state(
                row, other
            ) !=
            `CVH_SF_I
            && entry_tag(
                row, way
            ) == entry_tag(
                row, other
            )) begin
          line_twice = 1'b1;
        end
      end
    end
  endfunction

  // A valid entry of a line or a core that requests never use
  function automatic logic unused_value(input logic [ROW_W-1:0] row);
    unused_value = 1'b0;
    for (int way = 0; way < WAYS; way++) begin
      if (entry_state(
              row, way
          ) !=
          `CVH_SF_I
          && ((entry_tag(
              row, way
          ) >> USED_TAG_W) != '0 || (entry_presence(
              row, way
          ) >> USED_CORES) != '0)) begin
        unused_value = 1'b1;
      end
    end
  endfunction

  function automatic logic row_bad(input logic [ROW_W-1:0] row);
    return u_shared(row) || line_twice(row) || unused_value(row);
  endfunction

  // ==========================================================================
  // Environment
  // ==========================================================================

  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
  end

  // Requests of the first cores, on the first lines of the first sets
  always_comb begin
    m_used_cores : assume (new_src < USED_CORES && rep_src < USED_CORES);
    m_used_sets :
    assume (new_la[3+:SET_W] < USED_SETS && rep_la[3+:SET_W] < USED_SETS
            && rcv_row_set < USED_SETS);
    m_used_tags :
    assume ((new_la >> (3 + SET_W + USED_TAG_W)) == '0
            && (rep_la >> (3 + SET_W + USED_TAG_W)) == '0);
  end

`ifdef SF_COVER_QUIET
  // The cover task alone keeps the recovery, scrub and wait inputs idle and
  // offers only new lookups of line 0, which shortens the search for its
  // traces.
  m_cover_quiet :
  assume property (@(posedge clk) !rep_valid && !rcv_row_req && rcv_park_valid == '0 && !scrub_en
                   && !bw_full && bw_ways == '0 && !rc_query_hit && new_la == '0);
`endif

  // ==========================================================================
  // Properties
  // ==========================================================================

  // The checks are immediate, on the state of the current cycle, so that
  // k-induction at depth 1 assumes them in the step before the one it checks.
  wire [ENTRY_W-1:0] new_entry = u_sf.p4_new_entry;
  wire [STATE_W-1:0] new_state = new_entry[TAG_W+:STATE_W];
  wire [CORES-1:0] new_presence = new_entry[TAG_W+STATE_W+:CORES];
  wire [CORES-1:0] src_bit = CORES'(1) << u_sf.p4_src_reg;
  wire request = u_sf.p4_op_reg ==
  `CVH_REQ_READ_SHARED
  || u_sf.p4_op_reg ==
  `CVH_REQ_READ_UNIQUE
  || u_sf.p4_op_reg == `CVH_REQ_MAKE_UNIQUE;
  wire unique_write = u_sf.p4_lookup && u_sf.p4_write_new && new_state == `CVH_SF_U;
  wire               shared_write = u_sf.p4_lookup && u_sf.p4_write_new
                                    && (new_state == `CVH_SF_S || new_state == `CVH_SF_O)
                                    && (new_presence & (new_presence - CORES'(1))) != '0;
  wire [ROW_W-1:0] write_row = u_sf.p4_write_row;

  // Same-set interlock
  wire [3:0] stage_valid = {
    u_sf.p4_valid_reg, u_sf.p3_valid_reg, u_sf.p2_valid_reg, u_sf.p1_valid_reg
  };
  wire [4*SET_W-1:0] stage_set = {
    u_sf.p4_set_reg, u_sf.p3_set_reg, u_sf.p2_set_reg, u_sf.p1_set_reg
  };

  logic set_twice;
  always_comb begin
    set_twice = 1'b0;
    for (int stage = 0; stage < 4; stage++) begin
      for (int later = stage + 1; later < 4; later++) begin
        if (stage_valid[stage] && stage_valid[later]
            && stage_set[stage*SET_W+:SET_W] == stage_set[later*SET_W+:SET_W]) begin
          set_twice = 1'b1;
        end
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      // A lookup that writes U records the requester alone
      a_unique_owner : assert (!(unique_write && request && new_presence != src_bit));

      // A row written to the queue holds every U line once, with one core
      a_write_u_single : assert (!(row_wr_valid && u_shared(write_row)));
      a_write_line_once : assert (!(row_wr_valid && line_twice(write_row)));
      a_write_used : assert (!(row_wr_valid && unused_value(write_row)));

      a_one_pass_per_set : assert (!set_twice);

      // A row pushed into the write queue always finds a slot
      a_queue_room : assert (!(row_wr_valid && u_store.u_wqueue.open == '0));
    end
  end

  // A result that asks for CompAck is one of a ReadShared, ReadUnique or
  // MakeUnique with a completion that leads to one: CompUpgrade, or CompData
  // from a read at once or from a forwarding core
  logic [`CVH_REQ_OP_W-1:0] res_op_reg;
  always_ff @(posedge clk) res_op_reg <= u_sf.p4_op_reg;

  wire res_done = res_valid && !res_wait_way && !res_wait_free && !res_wait_recall
                  && !res_wait_park;
  wire res_forwards = res_fwd_valid
                      || (res_snp_valid && (res_snp_op == `CVH_SNP_SHARED_FWD
                                            || res_snp_op == `CVH_SNP_UNIQUE_FWD));
  wire res_ack_request = res_op_reg == `CVH_REQ_READ_SHARED || res_op_reg == `CVH_REQ_READ_UNIQUE
                         || res_op_reg == `CVH_REQ_MAKE_UNIQUE;
  wire res_ack_comp = res_reply == 2'd1 || (res_reply == 2'd0 && (res_rd_now || res_forwards));

  always_comb begin
    if (rst_n) begin
      a_res_ack_comp : assert (!(res_done && res_need_ack && !(res_ack_request && res_ack_comp)));

      // A forward always comes with its fallback read
      a_res_fwd_fallback : assert (!(res_done && res_forwards && !res_rd_nofwd));
    end
  end

  // ==========================================================================
  // Induction invariants
  // ==========================================================================

  // Pipeline rows
  always_comb begin
    if (rst_n) begin
      a_p2_row : assert (!(u_sf.p2_valid_reg && row_bad(row_rd_data)));
      a_p3_row : assert (!(u_sf.p3_valid_reg && row_bad(u_sf.p3_row_reg)));
      a_p4_row : assert (!(u_sf.p4_valid_reg && row_bad(u_sf.p4_row_reg)));
    end
  end

  // Age matrix, bit slot * SLOTS + other set when slot is older than other
  wire [      SLOTS-1:0] slot_valid = u_store.u_wqueue.valid_reg;
  wire [SLOTS*SLOTS-1:0] older;

  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot
    wire [ROW_W-1:0] slot_row = u_store.u_wqueue.data_reg[slot];

    assign older[slot*SLOTS+:SLOTS] = u_store.u_wqueue.older_reg[slot];

    always_comb begin
      if (rst_n) a_slot_row : assert (!(slot_valid[slot] && row_bad(slot_row)));
    end
  end

  // Valid slots in a strict order of age
  logic age_broken;
  always_comb begin
    age_broken = 1'b0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      for (int other = slot + 1; other < SLOTS; other++) begin
        if (slot_valid[slot] && slot_valid[other]
            && older[slot*SLOTS+other] == older[other*SLOTS+slot]) begin
          age_broken = 1'b1;
        end
      end
    end
    // With three ordered pairs, equal bits around 0, 1 and 2 form a cycle
    if (&slot_valid && older[0*SLOTS+1] == older[1*SLOTS+2]
        && older[1*SLOTS+2] == older[2*SLOTS+0]) begin
      age_broken = 1'b1;
    end
  end

  // Bank rows. Row 0 is the only row of a bank at 4 sets.
  for (genvar bank = 0; bank < `CVH_SF_BANKS; bank++) begin : g_bank
    wire [ROW_W-1:0] bank_row = u_store.g_bank[bank].u_bank.u_ram.store[0];
    wire [ROW_W-1:0] read_row = u_store.g_bank[bank].u_bank.u_ram.rdata_reg;
    wire [ROW_W-1:0] drain_row = u_store.wq_drain_data[bank*ROW_W+:ROW_W];
    wire [SLOTS-1:0] head = u_store.u_wqueue.head[bank];
    wire read_used = u_sf.p2_valid_reg && !u_store.p2_byp_reg && u_store.p2_bank_reg == bank;

    always_comb begin
      if (rst_n) begin
        a_bank_row : assert (!(init_done && row_bad(bank_row)));

        // RAM output that P2 takes
        a_read_row : assert (!(read_used && row_bad(read_row)));

        // A bank drains its one oldest slot
        a_head_one : assert ((head & (head - SLOTS'(1))) == '0);
        a_drain_row : assert (!(u_store.wq_drain[bank] && row_bad(drain_row)));
      end
    end
  end

  // Bank budget of P0: queued rows and passes in P1 to P4 of a bank
  localparam CNT_W = $clog2(SLOTS + 1);

  for (genvar bank = 0; bank < `CVH_SF_BANKS; bank++) begin : g_budget
    wire [CNT_W-1:0] queued = queue_count[bank*CNT_W+:CNT_W];
    wire [      2:0] in_flight = 3'(stage_valid[0] && stage_set[0*SET_W+:2] == bank)
                                 + 3'(stage_valid[1] && stage_set[1*SET_W+:2] == bank)
                                 + 3'(stage_valid[2] && stage_set[2*SET_W+:2] == bank)
                                 + 3'(stage_valid[3] && stage_set[3*SET_W+:2] == bank);

    always_comb begin
      if (rst_n) begin
        a_bank_queued : assert (queued <= CNT_W'(2));
        a_bank_budget : assert (4'(queued) + 4'(in_flight) <= 4'd4);
      end
    end
  end

  // P3 and P4 hold the lookup of their own row: the hit way, or no valid
  // entry of the tag. Stating it at P3 keeps the lookup out of the step
  // that checks the write.
  function automatic logic tag_found(input logic [ROW_W-1:0] row, input logic [TAG_W-1:0] tag);
    tag_found = 1'b0;
    for (int way = 0; way < WAYS; way++) begin
      if (entry_state(row, way) != `CVH_SF_I && entry_tag(row, way) == tag) tag_found = 1'b1;
    end
  endfunction

  function automatic logic hit_wrong(
      input logic [ROW_W-1:0] row, input logic [TAG_W-1:0] tag, input logic [CORE_W-1:0] src,
      input logic [3:0] way, input logic [STATE_W-1:0] hit_state,
      input logic [CORES-1:0] hit_presence, input logic r_in_p, input logic pr_empty);
    logic [ENTRY_W-1:0] entry;
    logic [  CORES-1:0] presence;
    logic [  CORES-1:0] src_bit;
    entry    = row[way*CODE_W+:ENTRY_W];
    presence = entry[TAG_W+STATE_W+:CORES];
    src_bit  = CORES'(1) << src;
    return way >= 4'(WAYS) || entry[TAG_W+:STATE_W] == `CVH_SF_I || entry[0+:TAG_W] != tag
        || hit_state != entry[TAG_W+:STATE_W] || hit_presence != presence
        || r_in_p != ((presence & src_bit) != '0) || pr_empty != ((presence & ~src_bit) == '0);
  endfunction

  wire p3_hit_wrong = hit_wrong(
      u_sf.p3_row_reg,
      u_sf.p3_tag_reg,
      u_sf.p3_src_reg,
      u_sf.p3_way,
      u_sf.p3_hit_state,
      u_sf.p3_hit_presence,
      u_sf.p3_r_in_p,
      u_sf.p3_pr_empty
  );
  wire p4_hit_wrong = hit_wrong(
      u_sf.p4_row_reg,
      u_sf.p4_tag_reg,
      u_sf.p4_src_reg,
      u_sf.p4_way_reg,
      u_sf.p4_hit_state_reg,
      u_sf.p4_hit_presence_reg,
      u_sf.p4_r_in_p_reg,
      u_sf.p4_pr_empty_reg
  );
  wire p3_miss_wrong = !u_sf.p3_hit && tag_found(u_sf.p3_row_reg, u_sf.p3_tag_reg);
  wire p4_miss_wrong = !u_sf.p4_hit_reg && tag_found(u_sf.p4_row_reg, u_sf.p4_tag_reg);

  // Every pass carries a used line and core
  function automatic logic pass_unused(input logic valid, input logic [TAG_W-1:0] tag,
                                       input logic [CORE_W-1:0] src);
    return valid && ((tag >> USED_TAG_W) != '0 || src >= USED_CORES);
  endfunction

  wire stage_unused = pass_unused(
      u_sf.p1_valid_reg, u_sf.p1_tag_reg, u_sf.p1_src_reg
  ) || pass_unused(
      u_sf.p2_valid_reg, u_sf.p2_tag_reg, u_sf.p2_src_reg
  ) || pass_unused(
      u_sf.p3_valid_reg, u_sf.p3_tag_reg, u_sf.p3_src_reg
  ) || pass_unused(
      u_sf.p4_valid_reg, u_sf.p4_tag_reg, u_sf.p4_src_reg
  );

  wire pass_in_flight = |stage_valid;
  wire p2_bypass = u_store.p2_byp_reg;
  wire [1:0] p2_slot = u_store.p2_byp_slot_reg;

  always_comb begin
    if (rst_n) begin
      a_slot_age : assert (!age_broken);

      a_p3_hit : assert (!(u_sf.p3_valid_reg && u_sf.p3_hit && p3_hit_wrong));
      a_p3_miss : assert (!(u_sf.p3_valid_reg && p3_miss_wrong));
      a_p4_hit : assert (!(u_sf.p4_valid_reg && u_sf.p4_hit_reg && p4_hit_wrong));
      a_p4_miss : assert (!(u_sf.p4_valid_reg && p4_miss_wrong));

      // P2 reads a valid slot or the row its bank returned
      a_p2_slot :
      assert (!(u_sf.p2_valid_reg && p2_bypass && (p2_slot >= 2'(SLOTS) || !slot_valid[p2_slot])));

      a_stage_used : assert (!stage_unused);

      // Passes and queued rows only after initialization
      a_pass_after_init : assert (!(pass_in_flight && !init_done));
      a_queue_after_init : assert (!(slot_valid != '0 && !init_done));
    end
  end

  // ==========================================================================
  // Reachability
  // ==========================================================================

  // First line written shared by two cores, and a later U write of it
  logic             shared_seen_reg;
  logic [SET_W-1:0] shared_set_reg;
  logic [TAG_W-1:0] shared_tag_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shared_seen_reg <= 1'b0;
    end else if (shared_write && !shared_seen_reg) begin
      shared_seen_reg <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (shared_write && !shared_seen_reg) begin
      shared_set_reg <= u_sf.p4_set_reg;
      shared_tag_reg <= u_sf.p4_tag_reg;
    end
  end

  c_unique_write :
  cover property (@(posedge clk) disable iff (!rst_n) unique_write && request);

  c_shared_write :
  cover property (@(posedge clk) disable iff (!rst_n) shared_write);

  c_unique_after_shared :
  cover property (@(posedge clk) disable iff (!rst_n)
                  unique_write && request && shared_seen_reg && u_sf.p4_set_reg == shared_set_reg
                  && u_sf.p4_tag_reg == shared_tag_reg);

endmodule
