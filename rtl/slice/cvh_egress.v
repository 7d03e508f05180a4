// ============================================================================
// cvh_egress.v
// Response channel arbiter with the fast Grant
// ============================================================================
`include "cvh_defs.vh"

module cvh_egress #(
    parameter TRACKERS = 64,
    parameter VICTIMS  = 64
) (
    input wire clk,
    input wire rst_n,

    // Fast Grant from P4
    input  wire                        fg_valid,
    input  wire [$clog2(TRACKERS)-1:0] fg_trk,
    output wire                        fg_ready,
    output wire                        fg_sent_valid,
    output wire [$clog2(TRACKERS)-1:0] fg_sent_trk,
    input  wire [        TRACKERS-1:0] trk_acking,

    // Tracker flags and fields
    input  wire [               TRACKERS-1:0] trk_msg_req,
    input  wire [TRACKERS*`CVH_MRSP_OP_W-1:0] trk_msg_op,
    input  wire [   TRACKERS*`CVH_CORE_W-1:0] trk_src,
    input  wire [    TRACKERS*`CVH_TXN_W-1:0] trk_txn,
    input  wire [               TRACKERS-1:0] trk_dirty,
    output wire                               msg_sent_valid,
    output wire [       $clog2(TRACKERS)-1:0] msg_sent_trk,

    // Ingress messages
    input  wire                      ing_msg_valid,
    output wire                      ing_msg_ready,
    input  wire [`CVH_MRSP_OP_W-1:0] ing_msg_op,
    input  wire [   `CVH_CORE_W-1:0] ing_msg_tgt,
    input  wire [    `CVH_TXN_W-1:0] ing_msg_txn,
    input  wire [  `CVH_CLASS_W-1:0] ing_msg_class,

    // Victim entry allocation
    input  wire                        vic_free_valid,
    input  wire [ $clog2(VICTIMS)-1:0] vic_free_idx,
    output wire                        vic_alloc_valid,
    output wire [$clog2(TRACKERS)-1:0] vic_alloc_trk,
    output wire                        vic_free_named,

    // Response channel
    output wire                      m_rsp_valid,
    input  wire                      m_rsp_ready,
    output wire [`CVH_MRSP_OP_W-1:0] m_rsp_opcode,
    output wire [   `CVH_CORE_W-1:0] m_rsp_tgt,
    output wire [    `CVH_TXN_W-1:0] m_rsp_txn,
    output wire [   `CVH_HTID_W-1:0] m_rsp_htid,
    output wire                      m_rsp_dirty,
    output wire [  `CVH_CLASS_W-1:0] m_rsp_class
);

  localparam TRK_W = $clog2(TRACKERS);
  localparam VIC_W = $clog2(VICTIMS);
  localparam OP_W = `CVH_MRSP_OP_W;

  // ==========================================================================
  // Tracker message pick
  // ==========================================================================

  reg                    pick_valid_reg;
  reg     [   TRK_W-1:0] pick_trk_reg;
  reg                    pick_wdata_go_reg;
  reg                    out_valid_reg;
  reg                    out_from_trk_reg;
  reg                    out_fast_reg;
  reg                    out_wdata_go_reg;
  reg     [   TRK_W-1:0] out_trk_reg;

  // Per-tracker WriteDataGo decode
  reg     [TRACKERS-1:0] trk_wdata_go;
  integer                t;
  always @* begin
    for (t = 0; t < TRACKERS; t = t + 1) begin
      trk_wdata_go[t] = (trk_msg_op[t*OP_W+:OP_W] == `CVH_MRSP_WDATA_GO);
    end
  end

  // Only one WriteDataGo is between pick and acceptance at a time. Its entry
  // number is taken from vic_free_idx when it enters the output register, and
  // that index moves on the edge of the allocation, so no entry is named twice.
  wire                pick_wdata_go = pick_valid_reg && pick_wdata_go_reg;
  wire                out_wdata_go = out_valid_reg && out_wdata_go_reg;
  wire                wdata_go_open = vic_free_valid && !pick_wdata_go && !out_wdata_go;

  // A tracker stays out of the arbiter from its pick until msg_sent
  wire                out_trk_valid = out_valid_reg && out_from_trk_reg;
  wire [TRACKERS-1:0] pick_mask = {{(TRACKERS - 1) {1'b0}}, pick_valid_reg} << pick_trk_reg;
  wire [TRACKERS-1:0] out_mask = {{(TRACKERS - 1) {1'b0}}, out_trk_valid} << out_trk_reg;
  wire [TRACKERS-1:0] wdata_go_mask = trk_wdata_go & {TRACKERS{!wdata_go_open}};
  wire [TRACKERS-1:0] arb_req = trk_msg_req & ~pick_mask & ~out_mask & ~wdata_go_mask;

  wire                arb_valid;
  wire [TRACKERS-1:0] arb_grant;
  wire [   TRK_W-1:0] arb_idx;

  // ==========================================================================
  // Output arbitration
  // ==========================================================================

  // A fast Grant offer takes the cycle, even one that is refused. Tracker and
  // ingress messages alternate when both wait.
  reg                 ing_last_reg;

  wire                out_open = !out_valid_reg || m_rsp_ready;
  wire                trk_ready = pick_valid_reg && (!pick_wdata_go_reg || vic_free_valid);
  // A tracker whose previous transaction still waits for CompAck takes its
  // Grant through the message path instead, after that CompAck.
  wire                fast_ok = fg_valid && !trk_acking[fg_trk];
  wire                take_fast = fast_ok && out_open;
  wire                both = trk_ready && ing_msg_valid;
  wire                take_trk = out_open && !fg_valid && trk_ready && (!both || ing_last_reg);
  wire                take_ing = out_open && !fg_valid && ing_msg_valid && (!both || !ing_last_reg);

  wire                pick_open = !pick_valid_reg || take_trk;
  wire                pick_load = arb_valid && pick_open;

  cvh_rr_arb #(
      .N(TRACKERS)
  ) u_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (arb_req),
      .advance    (pick_load),
      .grant_valid(arb_valid),
      .grant      (arb_grant),
      .grant_idx  (arb_idx)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      pick_valid_reg <= 1'b0;
    end else if (pick_open) begin
      pick_valid_reg <= arb_valid;
    end
  end

  always @(posedge clk) begin
    if (pick_open) begin
      pick_trk_reg      <= arb_idx;
      pick_wdata_go_reg <= |(arb_grant & trk_wdata_go);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      ing_last_reg <= 1'b0;
    end else if (both && (take_trk || take_ing)) begin
      ing_last_reg <= take_ing;
    end
  end

  // ==========================================================================
  // Output register
  // ==========================================================================

  // Payload of the tracker pick and the ingress message
  wire [        OP_W-1:0] pick_op = trk_msg_op[pick_trk_reg*OP_W+:OP_W];
  wire                    pick_dirty = (pick_op == `CVH_MRSP_COMP_UPG) && trk_dirty[pick_trk_reg];
  wire [  `CVH_VIC_W-1:0] pick_vic = {{(`CVH_VIC_W - VIC_W) {1'b0}}, vic_free_idx};
  wire [  `CVH_TRK_W-1:0] pick_trk = {{(`CVH_TRK_W - TRK_W) {1'b0}}, pick_trk_reg};
  wire [  `CVH_TRK_W-1:0] pick_entry = pick_wdata_go_reg ? pick_vic : pick_trk;
  wire [             1:0] pick_kind = pick_wdata_go_reg ? `CVH_HTID_VIC : `CVH_HTID_TRK;
  wire                    ing_retry = (ing_msg_op == `CVH_MRSP_RETRY_ACK);
  wire                    ing_pcrd = (ing_msg_op == `CVH_MRSP_PCRD_GRANT);
  wire [`CVH_CLASS_W-1:0] ing_class = ing_msg_class & {`CVH_CLASS_W{ing_retry || ing_pcrd}};

  reg  [        OP_W-1:0] out_opcode_reg;
  reg  [ `CVH_CORE_W-1:0] out_tgt_reg;
  reg  [  `CVH_TXN_W-1:0] out_txn_reg;
  reg  [ `CVH_HTID_W-1:0] out_htid_reg;
  reg                     out_dirty_reg;
  reg  [`CVH_CLASS_W-1:0] out_class_reg;

  // One index selects the tracker fields for either source
  wire [       TRK_W-1:0] load_trk = fg_valid ? fg_trk : pick_trk_reg;
  wire [ `CVH_CORE_W-1:0] load_tgt = trk_src[load_trk*`CVH_CORE_W+:`CVH_CORE_W];
  wire [  `CVH_TXN_W-1:0] load_txn = trk_txn[load_trk*`CVH_TXN_W+:`CVH_TXN_W];

  always @(posedge clk) begin
    if (!rst_n) begin
      out_valid_reg    <= 1'b0;
      out_from_trk_reg <= 1'b0;
      out_fast_reg     <= 1'b0;
      out_wdata_go_reg <= 1'b0;
    end else if (take_fast || take_trk || take_ing) begin
      out_valid_reg    <= 1'b1;
      out_from_trk_reg <= take_trk;
      out_fast_reg     <= take_fast;
      out_wdata_go_reg <= take_trk && pick_wdata_go_reg;
    end else if (m_rsp_ready) begin
      out_valid_reg <= 1'b0;
    end
  end

  // Message fields, read only with out_valid_reg
  always @(posedge clk) begin
    if (take_fast) begin
      out_trk_reg    <= fg_trk;
      out_opcode_reg <= `CVH_MRSP_GRANT;
      out_tgt_reg    <= load_tgt;
      out_txn_reg    <= load_txn;
      out_htid_reg   <= {`CVH_HTID_TRK, {(`CVH_TRK_W - TRK_W) {1'b0}}, fg_trk};
      out_dirty_reg  <= 1'b0;
      out_class_reg  <= {`CVH_CLASS_W{1'b0}};
    end else if (take_trk) begin
      out_trk_reg    <= pick_trk_reg;
      out_opcode_reg <= pick_op;
      out_tgt_reg    <= load_tgt;
      out_txn_reg    <= load_txn;
      out_htid_reg   <= {pick_kind, pick_entry};
      out_dirty_reg  <= pick_dirty;
      out_class_reg  <= {`CVH_CLASS_W{1'b0}};
    end else if (take_ing) begin
      out_opcode_reg <= ing_msg_op;
      out_tgt_reg    <= ing_msg_tgt;
      out_txn_reg    <= ing_msg_txn;
      out_htid_reg   <= {`CVH_HTID_W{1'b0}};
      out_dirty_reg  <= 1'b0;
      out_class_reg  <= ing_class;
    end
  end

  assign fg_ready        = out_open && !trk_acking[fg_trk];
  assign ing_msg_ready   = take_ing;

  assign m_rsp_valid     = out_valid_reg;
  assign m_rsp_opcode    = out_opcode_reg;
  assign m_rsp_tgt       = out_tgt_reg;
  assign m_rsp_txn       = out_txn_reg;
  assign m_rsp_htid      = out_htid_reg;
  assign m_rsp_dirty     = out_dirty_reg;
  assign m_rsp_class     = out_class_reg;

  assign msg_sent_valid  = out_valid_reg && m_rsp_ready && out_from_trk_reg;
  assign msg_sent_trk    = out_trk_reg;

  assign fg_sent_valid   = out_valid_reg && m_rsp_ready && out_fast_reg;
  assign fg_sent_trk     = out_trk_reg;

  assign vic_alloc_valid = msg_sent_valid && out_wdata_go_reg;
  assign vic_alloc_trk   = out_trk_reg;
  assign vic_free_named  = out_wdata_go;

endmodule
