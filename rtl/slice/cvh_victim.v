// ============================================================================
// cvh_victim.v
// Victim entries, WriteData intake and write ordering
// ============================================================================
`include "cvh_defs.vh"

module cvh_victim #(
    parameter VICTIMS  = 64,
    parameter TRACKERS = 64
) (
    input  wire                                 clk,
    input  wire                                 rst_n,
    input  wire                                 init_done,
    // Allocation
    output wire                                 vic_free_valid,
    output wire [          $clog2(VICTIMS)-1:0] vic_free_idx,
    input  wire                                 vic_alloc_valid,
    input  wire [         $clog2(TRACKERS)-1:0] vic_alloc_trk,
    input  wire [                `CVH_LA_W-1:0] vic_alloc_la,
    // Recall entries
    input  wire                                 recall_take,
    output wire                                 rc_entry_ok,
    input  wire                                 res_recall_valid,
    input  wire [                `CVH_LA_W-1:0] res_recall_la,
    // The bound checker reads the recalled state.
    // verilator lint_off UNUSEDSIGNAL
    input  wire [             `CVH_STATE_W-1:0] res_recall_state,
    // verilator lint_on UNUSEDSIGNAL
    input  wire [               `CVH_CORES-1:0] res_recall_presence,
    output wire [                  VICTIMS-1:0] vic_recalling,
    input  wire [                `CVH_LA_W-1:0] rc_alloc_la,
    output wire                                 rc_alloc_hit,
    output wire [          $clog2(VICTIMS)-1:0] rc_alloc_vic,
    input  wire [                `CVH_LA_W-4:0] rc_query_line,
    output wire                                 rc_query_hit,
    output wire [          $clog2(VICTIMS)-1:0] rc_query_vic,
    // Recall snoops and responses
    output wire [                       VICTIMS-1:0] vic_snp_req,
    input  wire [               $clog2(VICTIMS)-1:0] vic_snp_rd_vic,
    output wire [                     `CVH_LA_W-1:0] vic_snp_rd_la,
    output wire [                    `CVH_CORES-1:0] vic_snp_rd_targets,
    input  wire                                      vic_snp_sent_valid,
    input  wire [               $clog2(VICTIMS)-1:0] vic_snp_sent_vic,
    input  wire [                `CVH_RSP_SLOTS-1:0] vic_rsp_valid,
    input  wire [`CVH_RSP_SLOTS*$clog2(VICTIMS)-1:0] vic_rsp_vic,
    input  wire [    `CVH_RSP_SLOTS*`CVH_CORE_W-1:0] vic_rsp_src,
    // Inbound data channel
    input  wire                                 s_dat_valid,
    output wire                                 s_dat_ready,
    input  wire [           `CVH_SDAT_OP_W-1:0] s_dat_opcode,
    input  wire [              `CVH_HTID_W-1:0] s_dat_htid,
    input  wire [              `CVH_CORE_W-1:0] s_dat_src,
    input  wire [                `CVH_PA_W-1:0] s_dat_addr,
    input  wire                                 s_dat_dirty,
    input  wire                                 s_dat_beat,
    input  wire [              `CVH_DATA_W-1:0] s_dat_data,
    input  wire                                 s_dat_poison,
    output wire                                 s_dat_crd,
    input  wire                                 crd_hold,
    // Victim data write
    output wire                                 vd_wr_valid,
    output wire [            $clog2(VICTIMS):0] vd_wr_row,
    output wire [              `CVH_DATA_W-1:0] vd_wr_data,
    output wire                                 vd_wr_poison,
    output wire                                 wdata_done_valid,
    output wire [         $clog2(TRACKERS)-1:0] wdata_done_trk,
    // Memory writes
    output wire [                  VICTIMS-1:0] vic_wr_req,
    output wire [        VICTIMS*`CVH_LA_W-1:0] vic_la,
    input  wire                                 wr_issue_valid,
    input  wire [          $clog2(VICTIMS)-1:0] wr_issue_vic,
    input  wire                                 wr_done_valid,
    input  wire [          $clog2(VICTIMS)-1:0] wr_done_vic,
    input  wire [                          1:0] wr_done_resp,
    input  wire                                 wr_done_retry,
    // Snoop data for trackers
    output wire                                 drsp_valid,
    output wire [         $clog2(TRACKERS)-1:0] drsp_trk,
    output wire                                 drsp_dirty,
    output wire                                 proto_err_valid,
    output wire [                          3:0] proto_err_code,
    output wire [              `CVH_HTID_W-1:0] proto_err_htid,
    output wire [                          1:0] proto_rsp_count,
    output wire [              `CVH_HTID_W-1:0] proto_rsp_htid,
    // Read hold query
    input  wire [                `CVH_LA_W-1:0] hold_la,
    output wire                                 hold_hit,
    // A line copied into an entry taken through vic_alloc
    input  wire                       cp_done_valid,
    input  wire [$clog2(VICTIMS)-1:0] cp_done_vic,
    // Set recovery
    input  wire                                 rcv_rsv_req,
    output wire                                 rcv_rsv_done,
    output wire [          $clog2(VICTIMS)-1:0] rcv_rsv_first,
    input  wire                                 rcv_release,
    input  wire                                 rcv_snp_req,
    input  wire [                `CVH_LA_W-1:0] rcv_snp_la,
    input  wire [                `CVH_LA_W-1:0] rcv_snp_mask,
    input  wire                                 rcv_collect,
    output wire                                 rcv_owed,
    output wire [                  VICTIMS-1:0] vic_snp_inv_set,
    output wire [                  VICTIMS-1:0] vic_collecting
);

  localparam VIC_W = $clog2(VICTIMS);
  localparam TRK_W = $clog2(TRACKERS);
  localparam CRD_W = $clog2(`CVH_CRD_DAT + 1) + 1;
  localparam [VICTIMS-1:0] ONE = {{(VICTIMS - 1) {1'b0}}, 1'b1};
  localparam CORES = `CVH_CORES;
  localparam CORE_W = `CVH_CORE_W;
  localparam SLOTS = `CVH_RSP_SLOTS;
  localparam [CORES-1:0] CORE_ONE = {{(CORES - 1) {1'b0}}, 1'b1};
  localparam FREE_W = $clog2(VICTIMS + 1);
  localparam [FREE_W-1:0] KEPT = 4;
  localparam [FREE_W-1:0] ALL_FREE = VICTIMS[FREE_W-1:0];

  // --------------------------------------------------------------------------
  // Entry state
  // --------------------------------------------------------------------------
  reg  [          VICTIMS-1:0] occ_reg;
  reg  [          VICTIMS-1:0] kind_recall_reg;
  reg  [          VICTIMS-1:0] data_done_reg;
  reg  [          VICTIMS-1:0] issued_reg;
  reg  [          VICTIMS-1:0] tail_reg;
  reg  [          VICTIMS-1:0] pred_valid_reg;
  reg  [            VIC_W-1:0] pred_idx_reg    [0:VICTIMS-1];
  reg  [            TRK_W-1:0] owner_reg       [0:VICTIMS-1];
  reg  [VICTIMS*`CVH_LA_W-1:0] la_reg;

  // Recall state
  wire [          VICTIMS-1:0] recalling;
  wire [          VICTIMS-1:0] rc_finish;
  wire [          VICTIMS-1:0] rc_dirty;
  wire [          VICTIMS-1:0] rc_dat_pending;
  wire [                  1:0] rc_rsp_err_count;
  wire [            VIC_W-1:0] rc_rsp_err_vic;

  // Set recovery: reserved entries, and SnpRespData steered into them
  reg  [          VICTIMS-1:0] rsv_reg;
  reg  [           FREE_W-1:0] rsv_count_reg;
  reg  [            VIC_W-1:0] rsv_first_reg;
  reg  [          VICTIMS-1:0] rsv_pick;
  reg  [            VIC_W-1:0] rsv_pick_idx;
  wire                         rsv_block;
  wire                         rsv_take;
  wire [          VICTIMS-1:0] rsv_take_mask;
  wire [          VICTIMS-1:0] rsv_keep;
  wire                         rcv_hit;
  wire                         rcv_store;
  wire                         rcv_proto;
  wire [            VIC_W-1:0] rcv_row_entry;
  wire [          VICTIMS-1:0] rcv_take_mask;
  wire [          VICTIMS-1:0] rcv_done_mask;
  wire [          VICTIMS-1:0] rcv_pred_vec;
  reg  [            VIC_W-1:0] rcv_pred_idx;
  wire [            SLOTS-1:0] rcv_rsp_hit;
  reg  [            CORES-1:0] rcv_owed_reg;
  wire [          VICTIMS-1:0] rc_snp_req;

  // --------------------------------------------------------------------------
  // Line compares
  // --------------------------------------------------------------------------
  reg  [          VICTIMS-1:0] alloc_match;
  reg  [          VICTIMS-1:0] recall_match;
  reg  [          VICTIMS-1:0] hold_match;

  // An allocation looks for its predecessor one cycle late, from registers
  reg                 pend_valid_reg;
  reg [    VIC_W-1:0] pend_idx_reg;
  reg [`CVH_LA_W-1:0] pend_la_reg;

  wire [VICTIMS-1:0] pend_mask = {VICTIMS{pend_valid_reg}} & (ONE << pend_idx_reg);

  always @* begin : b_line_match
    integer                 v;
    reg     [`CVH_LA_W-1:0] line;
    for (v = 0; v < VICTIMS; v = v + 1) begin
      line            = la_reg[v*`CVH_LA_W+:`CVH_LA_W];
      alloc_match[v]  = pend_valid_reg && occ_reg[v] && !pend_mask[v] && (line == pend_la_reg);
      recall_match[v] = res_recall_valid && occ_reg[v] && (line == res_recall_la);
      hold_match[v]   = occ_reg[v] && (line == hold_la);
    end
  end

  assign hold_hit = |hold_match;

  // --------------------------------------------------------------------------
  // Free entry offers
  // --------------------------------------------------------------------------

  // Two entries are offered, one for WriteDataGo and one for a recall. A recall
  // entry is taken in P4 and filled one cycle later from the lookup result, so
  // it stays pending for that cycle and is kept out of both offers.
  reg              free_valid_reg;
  reg [ VIC_W-1:0] free_idx_reg;
  reg              rc_offer_valid_reg;
  reg [ VIC_W-1:0] rc_offer_idx_reg;
  reg              rc_pend_valid_reg;
  reg [ VIC_W-1:0] rc_pend_idx_reg;
  reg [FREE_W-1:0] free_count_reg;
  reg [ VIC_W-1:0] free_first_idx;
  reg [ VIC_W-1:0] free_last_idx;
  reg [FREE_W-1:0] free_base;

  wire [   VICTIMS-1:0] offer_mask = {VICTIMS{free_valid_reg}} & (ONE << free_idx_reg);
  wire [   VICTIMS-1:0] rc_offer_mask = {VICTIMS{rc_offer_valid_reg}} & (ONE << rc_offer_idx_reg);
  wire [   VICTIMS-1:0] rc_pend_mask = {VICTIMS{rc_pend_valid_reg}} & (ONE << rc_pend_idx_reg);
  wire [   VICTIMS-1:0] alloc_mask = {VICTIMS{vic_alloc_valid}} & offer_mask;
  wire [   VICTIMS-1:0] rc_alloc_mask = {VICTIMS{res_recall_valid}} & rc_pend_mask;
  wire [   VICTIMS-1:0] free_vec = ~occ_reg & ~offer_mask & ~rc_offer_mask & ~rc_pend_mask
                                  & ~rsv_reg;
  wire [   VICTIMS-1:0] free_first = free_vec & (~free_vec + ONE);

  // Highest free entry, by the same carry trick on the reversed vector
  reg  [   VICTIMS-1:0] free_rev;
  reg  [   VICTIMS-1:0] free_last_rev;

  always @* begin : b_free_pick
    integer v;
    for (v = 0; v < VICTIMS; v = v + 1) begin
      free_rev[v] = free_vec[VICTIMS-1-v];
    end
    free_last_rev  = free_rev & (~free_rev + ONE);
    free_first_idx = {VIC_W{1'b0}};
    free_last_idx  = {VIC_W{1'b0}};
    for (v = 0; v < VICTIMS; v = v + 1) begin
      if (free_first[v]) free_first_idx = free_first_idx | v[VIC_W-1:0];
      if (free_last_rev[VICTIMS-1-v]) free_last_idx = free_last_idx | v[VIC_W-1:0];
    end
  end

  // The WriteDataGo offer loads only while more than four entries stay free,
  // since an offer it cannot use would hide a kept entry from the recall.
  wire [FREE_W-1:0] free_after_recall = free_base - {{(FREE_W - 1) {1'b0}}, res_recall_valid}
                                        - {{(FREE_W - 1) {1'b0}}, recall_take};
  wire free_open_next = vic_alloc_valid ? (free_after_recall > KEPT + 1'b1) : (free_after_recall > KEPT);

  wire wdg_load = !free_valid_reg || vic_alloc_valid;
  wire rc_load = !rc_offer_valid_reg || recall_take;
  wire one_free = (free_first_idx == free_last_idx);

  // The next index is chosen with the offered entries already excluded, so the
  // allocation pulse only enables the update and stays off the priority chain.
  // When both offers reload and one entry is free, the recall gets it.
  always @(posedge clk) begin
    if (!rst_n) begin
      free_valid_reg     <= 1'b0;
      free_idx_reg       <= {VIC_W{1'b0}};
      rc_offer_valid_reg <= 1'b0;
      rc_offer_idx_reg   <= {VIC_W{1'b0}};
      rc_pend_valid_reg  <= 1'b0;
      rc_pend_idx_reg    <= {VIC_W{1'b0}};
    end else begin
      if (wdg_load) begin
        free_valid_reg <= |free_vec && free_open_next && !(rc_load && one_free);
        free_idx_reg   <= free_first_idx;
      end
      if (rc_load) begin
        rc_offer_valid_reg <= |free_vec;
        rc_offer_idx_reg   <= free_last_idx;
      end
      rc_pend_valid_reg <= recall_take;
      rc_pend_idx_reg   <= rc_offer_idx_reg;
    end
  end

  // WriteDataGo takes an entry only while more than four are free, so that
  // posted writes cannot stop replacement.
  assign vic_free_valid = free_valid_reg && (free_count_reg > KEPT) && !rsv_block;
  assign vic_free_idx   = free_idx_reg;
  assign rc_entry_ok    = rc_offer_valid_reg && !rsv_block;

  // --------------------------------------------------------------------------
  // Predecessor of a new entry
  // --------------------------------------------------------------------------

  // An entry taken through vic_alloc is occupied, named and made the tail of
  // its line on the allocation edge, but its predecessor is found in the next
  // cycle. This keeps the requester's pick and the line mux off the compare.
  always @(posedge clk) begin
    if (!rst_n) begin
      pend_valid_reg <= 1'b0;
    end else begin
      pend_valid_reg <= vic_alloc_valid;
    end
  end

  always @(posedge clk) begin
    if (vic_alloc_valid) begin
      pend_idx_reg <= free_idx_reg;
      pend_la_reg  <= vic_alloc_la;
    end
  end

  reg [VIC_W-1:0] pred_first_idx;
  reg [VIC_W-1:0] rc_pred_idx;

  wire                  release_valid = wr_done_valid && issued_reg[wr_done_vic] && !wr_done_retry;
  wire [   VICTIMS-1:0] release_mask = release_valid ? (ONE << wr_done_vic) : {VICTIMS{1'b0}};
  wire [   VICTIMS-1:0] pred_vec = alloc_match & tail_reg & ~release_mask;
  wire [   VICTIMS-1:0] rc_pred_vec = recall_match & tail_reg & ~release_mask;

  always @* begin : b_pred_first
    integer v;
    pred_first_idx = {VIC_W{1'b0}};
    rc_pred_idx    = {VIC_W{1'b0}};
    for (v = 0; v < VICTIMS; v = v + 1) begin
      if (pred_vec[v]) pred_first_idx = pred_first_idx | v[VIC_W-1:0];
      if (rc_pred_vec[v]) rc_pred_idx = rc_pred_idx | v[VIC_W-1:0];
    end
  end

  // --------------------------------------------------------------------------
  // Data intake
  // --------------------------------------------------------------------------
  reg                       ready_reg;
  reg                       in_valid_reg;
  reg  [`CVH_SDAT_OP_W-1:0] in_opcode_reg;
  reg  [   `CVH_HTID_W-1:0] in_htid_reg;
  reg                       in_dirty_reg;
  reg                       in_beat_reg;
  reg  [   `CVH_DATA_W-1:0] in_data_reg;
  reg                       in_poison_reg;
  reg  [     `CVH_LA_W-1:0] in_la_reg;
  reg  [    `CVH_CORES-1:0] in_src_reg;

  wire                      s_dat_take = s_dat_valid && ready_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      in_valid_reg <= 1'b0;
    end else begin
      in_valid_reg <= s_dat_take;
    end
  end

  always @(posedge clk) begin
    if (s_dat_take) begin
      in_opcode_reg <= s_dat_opcode;
      in_htid_reg   <= s_dat_htid;
      in_dirty_reg  <= s_dat_dirty;
      in_beat_reg   <= s_dat_beat;
      in_data_reg   <= s_dat_data;
      in_poison_reg <= s_dat_poison;
      in_src_reg    <= CORE_ONE << s_dat_src;
      if (!s_dat_beat) begin
        in_la_reg <= s_dat_addr[`CVH_PA_W-1:`CVH_LINE_OFS_W];
      end
    end
  end

  // Classify
  wire [VIC_W-1:0] in_entry = in_htid_reg[VIC_W-1:0];
  wire             in_to_victim = (in_htid_reg[`CVH_HTID_KIND] == `CVH_HTID_VIC);
  wire             in_to_trk = (in_htid_reg[`CVH_HTID_KIND] == `CVH_HTID_TRK);
  wire             in_is_write = (in_opcode_reg == `CVH_SDAT_WRITE_DATA);
  wire             in_is_snoop = (in_opcode_reg == `CVH_SDAT_SNP_DATA);
  // Data for a victim entry must name the entry's line. The compare is the
  // one made for every entry below, so only its result is selected here.
  reg  [VICTIMS-1:0] in_line_eq;
  wire in_line_ok = in_line_eq[in_entry];
  wire in_entry_open = occ_reg[in_entry] && !data_done_reg[in_entry] && !kind_recall_reg[in_entry];
  // An htid past the last entry of a reduced slice names no entry
  wire in_trk_known = ({1'b0, in_htid_reg[`CVH_TRK_W-1:0]} < TRACKERS[`CVH_TRK_W:0]);
  wire in_entry_known = ({1'b0, in_htid_reg[`CVH_VIC_W-1:0]} < VICTIMS[`CVH_VIC_W:0]);
  wire in_write_ok = in_is_write && in_to_victim && in_entry_known && in_entry_open && in_line_ok;
  wire in_snoop_ok = in_is_snoop && in_to_trk && in_trk_known;
  wire in_recall_ok = in_is_snoop && in_to_victim && in_entry_known && recalling[in_entry]
                      && in_line_ok;

  // A recall takes SnpRespData only from a core it still waits for, and only
  // one dirty SnpRespData. A later dirty one from a waited-for core is
  // dropped, neither written nor counted, so that the sender's own answer
  // still ends the recall. The sender is decoded at intake and the masks are
  // formed before the entry select, which keeps the select beside the line
  // check rather than behind it.
  wire [VICTIMS-1:0] recall_open = rc_dat_pending & ~(rc_dirty & {VICTIMS{in_dirty_reg}});
  wire in_recall_take = in_is_snoop && in_to_victim && in_entry_known && recall_open[in_entry]
                        && in_line_ok;
  wire in_recall_wait = rc_dat_pending[in_entry];
  wire in_second_dirty = in_valid_reg && in_recall_ok && in_recall_wait && !in_recall_take
                         && in_beat_reg;
  wire in_stranger = in_valid_reg && in_recall_ok && !in_recall_wait && in_beat_reg;

  wire in_proto_err = in_valid_reg && !in_write_ok && !in_snoop_ok && !in_recall_ok && !rcv_hit
                      && in_beat_reg;

  // Recall data is kept only when dirty
  wire in_store = in_write_ok || (in_recall_take && in_dirty_reg) || rcv_store;

  reg                   vd_wr_valid_reg;
  reg                   vd_wr_write_reg;
  reg [        VIC_W:0] vd_wr_row_reg;
  reg [`CVH_DATA_W-1:0] vd_wr_data_reg;
  reg                   vd_wr_poison_reg;
  reg                   drsp_valid_reg;
  reg [      TRK_W-1:0] drsp_trk_reg;
  reg                   drsp_dirty_reg;
  reg                   proto_err_valid_reg;
  reg [            3:0] proto_err_code_reg;
  reg [`CVH_HTID_W-1:0] proto_err_htid_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      vd_wr_valid_reg     <= 1'b0;
      drsp_valid_reg      <= 1'b0;
      proto_err_valid_reg <= 1'b0;
    end else begin
      vd_wr_valid_reg     <= in_valid_reg && in_store;
      drsp_valid_reg      <= in_valid_reg && in_snoop_ok && in_beat_reg;
      proto_err_valid_reg <= in_proto_err || in_second_dirty || in_stranger || rcv_proto;
    end
  end

  // Data naming an entry that expects none is code 6, a second dirty
  // SnpRespData for one recall is code 7, and SnpRespData that a recall or a
  // set recovery does not expect is code 5
  always @(posedge clk) begin
    proto_err_code_reg <= in_proto_err ? 4'd6 : in_second_dirty ? 4'd7 : 4'd5;
    proto_err_htid_reg <= in_htid_reg;
  end

  always @(posedge clk) begin
    vd_wr_write_reg  <= in_write_ok;
    vd_wr_row_reg    <= {rcv_store ? rcv_row_entry : in_entry, in_beat_reg};
    vd_wr_data_reg   <= in_data_reg;
    vd_wr_poison_reg <= in_poison_reg;
    drsp_trk_reg     <= in_htid_reg[TRK_W-1:0];
    drsp_dirty_reg   <= in_dirty_reg;
  end

  assign s_dat_ready     = ready_reg;
  assign vd_wr_valid     = vd_wr_valid_reg;
  assign vd_wr_row       = vd_wr_row_reg;
  assign vd_wr_data      = vd_wr_data_reg;
  assign vd_wr_poison    = vd_wr_poison_reg;
  assign drsp_valid      = drsp_valid_reg;
  assign drsp_trk        = drsp_trk_reg;
  assign drsp_dirty      = drsp_dirty_reg;
  assign proto_err_valid = proto_err_valid_reg;
  assign proto_err_code  = proto_err_code_reg;
  assign proto_err_htid  = proto_err_htid_reg;

  // WriteData complete
  wire [  VIC_W-1:0] vd_wr_entry = vd_wr_row_reg[VIC_W:1];
  wire               wdata_last = vd_wr_valid_reg && vd_wr_write_reg && vd_wr_row_reg[0];
  wire [VICTIMS-1:0] data_done_mask = wdata_last ? (ONE << vd_wr_entry) : {VICTIMS{1'b0}};

  reg             wdata_done_valid_reg;
  reg [TRK_W-1:0] wdata_done_trk_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      wdata_done_valid_reg <= 1'b0;
    end else begin
      wdata_done_valid_reg <= wdata_last;
    end
  end

  always @(posedge clk) begin
    wdata_done_trk_reg <= owner_reg[vd_wr_entry];
  end

  assign wdata_done_valid = wdata_done_valid_reg;
  assign wdata_done_trk   = wdata_done_trk_reg;

  // Copied line complete
  wire [VICTIMS-1:0] cp_done_mask = cp_done_valid ? (ONE << cp_done_vic) : {VICTIMS{1'b0}};

  // --------------------------------------------------------------------------
  // Set recovery
  // --------------------------------------------------------------------------
  localparam [FREE_W-1:0] RESERVE = 12;

  // Reservation takes one entry a cycle, never one of the two offered or the
  // pair about to be loaded into the offers, and stops other users meanwhile.
  wire [VICTIMS-1:0] free_rest = free_vec & ~free_first;
  wire [VICTIMS-1:0] free_second = free_rest & (~free_rest + ONE);
  reg  [VICTIMS-1:0] free_last;

  always @* begin : b_rsv_pick
    integer v;
    for (v = 0; v < VICTIMS; v = v + 1) begin
      free_last[v] = free_last_rev[VICTIMS-1-v];
    end
    rsv_pick     = free_second & ~free_last;
    rsv_pick_idx = {VIC_W{1'b0}};
    for (v = 0; v < VICTIMS; v = v + 1) begin
      if (rsv_pick[v]) rsv_pick_idx = rsv_pick_idx | v[VIC_W-1:0];
    end
  end

  assign rsv_block     = rcv_rsv_req && (rsv_count_reg != RESERVE);
  assign rsv_take      = rsv_block && |rsv_pick;
  assign rsv_take_mask = {VICTIMS{rsv_take}} & rsv_pick;
  assign rsv_keep      = rsv_reg & {VICTIMS{!rcv_release}};

  // SnpRespData to SnpInvalidateSet quotes the first entry and names its line.
  // Each dirty line takes the next reserved entry, the first entry last. The
  // first entry stays reserved until release, so its htid is never reused
  // while responses may still arrive.
  wire [VICTIMS-1:0] first_mask = ONE << rsv_first_reg;
  wire [VICTIMS-1:0] rcv_cand = rsv_reg & ~occ_reg & ~first_mask;
  wire [VICTIMS-1:0] rcv_low = rcv_cand & (~rcv_cand + ONE);
  wire [VICTIMS-1:0] rcv_pick = |rcv_cand ? rcv_low : (rsv_reg & ~occ_reg & first_mask);
  reg  [  VIC_W-1:0] rcv_pick_idx;
  reg                rcv_cur_ok_reg;
  reg  [  VIC_W-1:0] rcv_cur_reg;
  reg                vd_wr_rcv_reg;
  reg  [VICTIMS-1:0] rcv_match;

  always @* begin : b_rcv_pick
    integer v;
    rcv_pick_idx = {VIC_W{1'b0}};
    for (v = 0; v < VICTIMS; v = v + 1) begin
      in_line_eq[v] = (la_reg[v*`CVH_LA_W+:`CVH_LA_W] == in_la_reg);
      rcv_match[v]  = occ_reg[v] && in_line_eq[v];
      if (rcv_pick[v]) rcv_pick_idx = rcv_pick_idx | v[VIC_W-1:0];
    end
  end

  // Kept apart from the block above, which feeds rcv_pred_vec
  always @* begin : b_rcv_pred
    integer v;
    rcv_pred_idx = {VIC_W{1'b0}};
    for (v = 0; v < VICTIMS; v = v + 1) begin
      if (rcv_pred_vec[v]) rcv_pred_idx = rcv_pred_idx | v[VIC_W-1:0];
    end
  end

  wire in_set_ok = ((in_la_reg ^ rcv_snp_la) & rcv_snp_mask) == {`CVH_LA_W{1'b0}};
  // Data from a core that has sent its SnpResp is refused like an unknown
  // line, and its second beat is then recorded as code 5
  wire rcv_dat_owed = |(rcv_owed_reg & in_src_reg);
  wire rcv_take = rcv_hit && !in_beat_reg && in_dirty_reg && in_set_ok && rcv_dat_owed && |rcv_pick;
  wire rcv_beat1 = rcv_hit && in_beat_reg && rcv_cur_ok_reg;

  assign rcv_hit       = in_valid_reg && in_is_snoop && in_to_victim && rcv_collect
                         && (in_entry == rsv_first_reg);
  assign rcv_store     = rcv_take || rcv_beat1;
  assign rcv_proto     = rcv_hit && in_beat_reg && !rcv_cur_ok_reg && in_dirty_reg;
  assign rcv_row_entry = rcv_take ? rcv_pick_idx : rcv_cur_reg;
  assign rcv_take_mask = {VICTIMS{rcv_take}} & rcv_pick;
  assign rcv_pred_vec  = {VICTIMS{rcv_take}} & rcv_match & tail_reg & ~release_mask;
  assign rcv_done_mask = (vd_wr_valid_reg && vd_wr_rcv_reg) ? (ONE << vd_wr_entry)
                                                            : {VICTIMS{1'b0}};

  always @(posedge clk) begin
    if (!rst_n) begin
      rsv_reg        <= {VICTIMS{1'b0}};
      rsv_count_reg  <= {FREE_W{1'b0}};
      rsv_first_reg  <= {VIC_W{1'b0}};
      rcv_cur_ok_reg <= 1'b0;
      vd_wr_rcv_reg  <= 1'b0;
    end else begin
      if (rcv_release) begin
        rsv_reg       <= {VICTIMS{1'b0}};
        rsv_count_reg <= {FREE_W{1'b0}};
      end else begin
        rsv_reg       <= (rsv_reg | rsv_take_mask) & ~(rcv_take_mask & ~first_mask);
        rsv_count_reg <= rsv_count_reg + {{(FREE_W - 1) {1'b0}}, rsv_take};
      end
      if (rsv_take && rsv_count_reg == {FREE_W{1'b0}}) begin
        rsv_first_reg <= rsv_pick_idx;
      end
      if (in_valid_reg && !in_beat_reg) begin
        rcv_cur_ok_reg <= rcv_take;
      end
      vd_wr_rcv_reg <= in_valid_reg && rcv_beat1;
    end
  end

  always @(posedge clk) begin
    if (rcv_take) begin
      rcv_cur_reg <= rcv_pick_idx;
    end
  end

  // SnpInvalidateSet leaves through the recall snoop path from the first
  // entry, to all cores. From its handshake every core owes one SnpResp
  // quoting the entry, and the sequencer collects until none is owed.
  wire rcv_sent = rcv_snp_req && vic_snp_sent_valid && (vic_snp_sent_vic == rsv_first_reg);

  genvar r;
  generate
    for (r = 0; r < SLOTS; r = r + 1) begin : g_rcv_rsp
      assign rcv_rsp_hit[r] = rcv_collect && (vic_rsp_vic[r*VIC_W+:VIC_W] == rsv_first_reg);
    end
  endgenerate

  // A slot is refused when its sender owes nothing, or when slot 0 came from
  // the same core in this cycle
  reg [CORES-1:0] rcv_answered;
  reg [SLOTS-1:0] rcv_refused;
  reg [SLOTS-1:0] rcv_refused_reg;

  always @* begin : b_rcv_answer
    integer         j;
    reg [CORES-1:0] src;
    rcv_answered = {CORES{1'b0}};
    for (j = 0; j < SLOTS; j = j + 1) begin
      src            = CORE_ONE << vic_rsp_src[j*CORE_W+:CORE_W];
      rcv_refused[j] = vic_rsp_valid[j] && rcv_rsp_hit[j] && ~|(rcv_owed_reg & src & ~rcv_answered);
      if (vic_rsp_valid[j] && rcv_rsp_hit[j]) rcv_answered = rcv_answered | src;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      rcv_owed_reg    <= {CORES{1'b0}};
      rcv_refused_reg <= {SLOTS{1'b0}};
    end else begin
      rcv_owed_reg    <= rcv_sent ? {CORES{1'b1}} : (rcv_owed_reg & ~rcv_answered);
      rcv_refused_reg <= rcv_refused;
    end
  end

  // Refusals join those of the recalls, which never see these slots. The
  // first entry holds until the next reservation, so it needs no copy.
  reg [1:0] rcv_refused_count;

  always @* begin : b_rcv_refused_count
    integer j;
    rcv_refused_count = 2'd0;
    for (j = 0; j < SLOTS; j = j + 1) begin
      rcv_refused_count = rcv_refused_count + {1'b0, rcv_refused_reg[j]};
    end
  end

  wire             rsp_err_rcv_first = rcv_refused_reg[0] || (rc_rsp_err_count == 2'd0);
  wire [VIC_W-1:0] rsp_err_vic = rsp_err_rcv_first ? rsv_first_reg : rc_rsp_err_vic;

  assign proto_rsp_count = rc_rsp_err_count + rcv_refused_count;
  assign proto_rsp_htid  = {`CVH_HTID_VIC, {(`CVH_VIC_W - VIC_W) {1'b0}}, rsp_err_vic};

  assign vic_snp_inv_set = {VICTIMS{rcv_snp_req}} & first_mask;

  // The entry named by SnpInvalidateSet takes its responses while collecting
  assign vic_collecting  = {VICTIMS{rcv_collect}} & first_mask;
  assign vic_snp_req     = rc_snp_req | vic_snp_inv_set;
  assign rcv_owed        = |rcv_owed_reg;
  assign rcv_rsv_done    = (rsv_count_reg == RESERVE);
  assign rcv_rsv_first   = rsv_first_reg;

  // --------------------------------------------------------------------------
  // Recall
  // --------------------------------------------------------------------------
  cvh_victim_recall #(
      .VICTIMS(VICTIMS)
  ) u_recall (
      .clk            (clk),
      .rst_n          (rst_n),
      .alloc_valid    (res_recall_valid),
      .alloc_vic      (rc_pend_idx_reg),
      .alloc_la       (res_recall_la),
      .alloc_presence (res_recall_presence),
      .la             (la_reg),
      .snp_sent_valid (vic_snp_sent_valid && !vic_snp_inv_set[vic_snp_sent_vic]),
      .snp_sent_vic   (vic_snp_sent_vic),
      .rsp_valid      (vic_rsp_valid & ~rcv_rsp_hit),
      .rsp_vic        (vic_rsp_vic),
      .rsp_src        (vic_rsp_src),
      .dat_src        (in_src_reg),
      .dat_pending    (rc_dat_pending),
      .drsp_valid     (in_valid_reg && in_recall_take && in_beat_reg),
      .drsp_vic       (in_entry),
      .drsp_dirty     (in_dirty_reg),
      .recalling      (recalling),
      .finish         (rc_finish),
      .dirty          (rc_dirty),
      .snp_req        (rc_snp_req),
      .snp_rd_vic     (vic_snp_rd_vic),
      .snp_rd_la      (vic_snp_rd_la),
      .snp_rd_targets (vic_snp_rd_targets),
      .trk_la         (rc_alloc_la),
      .alloc_hit      (rc_alloc_hit),
      .alloc_hit_vic  (rc_alloc_vic),
      .query_line     (rc_query_line),
      .query_hit      (rc_query_hit),
      .query_vic      (rc_query_vic),
      .rsp_err_count  (rc_rsp_err_count),
      .rsp_err_vic    (rc_rsp_err_vic)
  );

  assign vic_recalling = recalling;

  // A recall with dirty data goes on to its memory write. One without frees,
  // but only after the older entries of its line, so that a line never loses
  // the entry that carries its tail bit while an older write is queued.
  wire [VICTIMS-1:0] rc_write_mask = rc_finish & rc_dirty;
  wire [VICTIMS-1:0] rc_free_mask = occ_reg & kind_recall_reg & ~recalling & ~data_done_reg
                                    & ~pred_valid_reg;

  // --------------------------------------------------------------------------
  // Credits
  // --------------------------------------------------------------------------
  reg init_seen_reg;
  reg crd_reg;
  reg [CRD_W-1:0] crd_count_reg;

  wire init_rise = init_done && !init_seen_reg;
  wire msg_done = s_dat_take && s_dat_beat;
  wire [CRD_W-1:0] crd_new = init_rise ? `CVH_CRD_DAT : {{(CRD_W - 1) {1'b0}}, msg_done};
  wire [CRD_W-1:0] crd_avail = crd_count_reg + crd_new;

  always @(posedge clk) begin
    if (!rst_n) begin
      init_seen_reg <= 1'b0;
      ready_reg     <= 1'b0;
      crd_reg       <= 1'b0;
      crd_count_reg <= {CRD_W{1'b0}};
    end else begin
      init_seen_reg <= init_seen_reg || init_done;
      ready_reg     <= init_seen_reg || init_done;
      crd_reg       <= (crd_avail != {CRD_W{1'b0}});
      crd_count_reg <= (crd_avail != {CRD_W{1'b0}}) ? crd_avail - 1'b1 : crd_avail;

      // Credits are kept back while the home sequencer's victim write waits
      if (crd_hold) begin
        crd_reg       <= 1'b0;
        crd_count_reg <= crd_avail;
      end
    end
  end

  assign s_dat_crd = crd_reg;

  // --------------------------------------------------------------------------
  // Entry update
  // --------------------------------------------------------------------------
  wire [VICTIMS-1:0] issue_mask = wr_issue_valid ? (ONE << wr_issue_vic) : {VICTIMS{1'b0}};
  // A failed write that is retried keeps its entry and requests again
  wire [VICTIMS-1:0] retry_mask = (wr_done_valid && wr_done_retry) ? (ONE << wr_done_vic) : {VICTIMS{1'b0}};
  wire [VICTIMS-1:0] taken_mask = alloc_mask | rc_alloc_mask | rcv_take_mask;
  wire [VICTIMS-1:0] freed_mask = release_mask | rc_free_mask;
  wire [VICTIMS-1:0] occ_next = (occ_reg | taken_mask) & ~freed_mask;

  // Free entries next cycle, not counting the pending recall entry. The count
  // is taken from registers only, and this cycle's allocations are subtracted
  // at the end, so that m_rsp_ready reaches only the last adder.
  always @* begin : b_free_count
    integer v;
    free_base = {FREE_W{1'b0}};
    for (v = 0; v < VICTIMS; v = v + 1) begin
      free_base = free_base + {{(FREE_W - 1) {1'b0}}, (!occ_reg[v] || freed_mask[v]) && !rsv_keep[v]};
    end
  end

  wire [FREE_W-1:0] free_taken = {{(FREE_W - 1) {1'b0}}, vic_alloc_valid}
                                 + {{(FREE_W - 1) {1'b0}}, res_recall_valid}
                                 + {{(FREE_W - 1) {1'b0}}, recall_take}
                                 + {{(FREE_W - 1) {1'b0}}, rsv_take};

  always @(posedge clk) begin : b_entry_state
    integer v;
    if (!rst_n) begin
      occ_reg         <= {VICTIMS{1'b0}};
      kind_recall_reg <= {VICTIMS{1'b0}};
      data_done_reg   <= {VICTIMS{1'b0}};
      issued_reg      <= {VICTIMS{1'b0}};
      tail_reg        <= {VICTIMS{1'b0}};
      pred_valid_reg  <= {VICTIMS{1'b0}};
      free_count_reg  <= ALL_FREE;
    end else begin
      occ_reg         <= occ_next;
      kind_recall_reg <= (kind_recall_reg & ~alloc_mask & ~rcv_take_mask) | rc_alloc_mask;
      data_done_reg   <= (data_done_reg | data_done_mask | rc_write_mask | cp_done_mask
                          | rcv_done_mask) & ~taken_mask;
      issued_reg      <= (issued_reg | issue_mask) & ~taken_mask & ~release_mask & ~retry_mask;
      tail_reg        <= (tail_reg & ~pred_vec & ~rc_pred_vec & ~rcv_pred_vec & ~freed_mask)
                         | taken_mask;
      free_count_reg  <= free_base - free_taken;
      for (v = 0; v < VICTIMS; v = v + 1) begin
        if (alloc_mask[v]) begin
          pred_valid_reg[v] <= 1'b0;
        end else if (pend_mask[v]) begin
          pred_valid_reg[v] <= |pred_vec;
        end else if (rc_alloc_mask[v]) begin
          pred_valid_reg[v] <= |rc_pred_vec;
        end else if (rcv_take_mask[v]) begin
          pred_valid_reg[v] <= |rcv_pred_vec;
        end else if (release_valid && pred_idx_reg[v] == wr_done_vic) begin
          pred_valid_reg[v] <= 1'b0;
        end
      end
    end
  end

  // Reservation and collection are separate sequencer states, so one line
  // serves both recovery writes.
  wire [`CVH_LA_W-1:0] rcv_line = rcv_collect ? in_la_reg : rcv_snp_la;

  always @(posedge clk) begin : b_entry_fields
    integer v;
    for (v = 0; v < VICTIMS; v = v + 1) begin
      if (alloc_mask[v]) begin
        owner_reg[v]                   <= vic_alloc_trk;
        la_reg[v*`CVH_LA_W+:`CVH_LA_W] <= vic_alloc_la;
      end else if (pend_mask[v]) begin
        pred_idx_reg[v] <= pred_first_idx;
      end else if (rc_alloc_mask[v]) begin
        pred_idx_reg[v]                <= rc_pred_idx;
        la_reg[v*`CVH_LA_W+:`CVH_LA_W] <= res_recall_la;
      end else if (rcv_take_mask[v] || rsv_take_mask[v]) begin
        la_reg[v*`CVH_LA_W+:`CVH_LA_W] <= rcv_line;
        if (rcv_take_mask[v]) begin
          pred_idx_reg[v] <= rcv_pred_idx;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Outputs to the memory port
  // --------------------------------------------------------------------------
  assign vic_wr_req   = occ_reg & data_done_reg & ~pred_valid_reg & ~issued_reg;
  assign vic_la       = la_reg;

  wire unused_resp = ^wr_done_resp;
  wire unused_ofs = ^s_dat_addr[`CVH_LINE_OFS_W-1:0];

endmodule
