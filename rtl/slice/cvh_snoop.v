// ============================================================================
// cvh_snoop.v
// Snoop sender and snoop response decode
// ============================================================================
`include "cvh_defs.vh"

module cvh_snoop #(
    parameter TRACKERS  = 64,
    parameter VICTIMS   = 64,
    parameter LINE_BUFS = 64
) (
    input wire clk,
    input wire rst_n,
    input wire init_done,
    // The bound checker reads slice_id to check the hash of every snoop address.
    // verilator lint_off UNUSEDSIGNAL
    input wire [`CVH_SLICE_W-1:0] slice_id,
    // verilator lint_on UNUSEDSIGNAL

    // Tracker flags and fields
    input  wire [              TRACKERS-1:0] trk_snp_req,
    input  wire [TRACKERS*`CVH_SNP_OP_W-1:0] trk_snp_op,
    input  wire [   TRACKERS*`CVH_CORES-1:0] trk_snp_targets,
    input  wire [    TRACKERS*`CVH_LA_W-1:0] trk_la,
    input  wire [  TRACKERS*`CVH_CORE_W-1:0] trk_src,
    input  wire [   TRACKERS*`CVH_TXN_W-1:0] trk_txn,
    output wire                              snp_sent_valid,
    output wire [      $clog2(TRACKERS)-1:0] snp_sent_trk,

    // Recall snoops of victim entries
    input  wire [           VICTIMS-1:0] vic_snp_req,
    output wire [   $clog2(VICTIMS)-1:0] vic_snp_rd_vic,
    input  wire [         `CVH_LA_W-1:0] vic_snp_rd_la,
    input  wire [        `CVH_CORES-1:0] vic_snp_rd_targets,
    output wire                          vic_snp_sent_valid,
    output wire [   $clog2(VICTIMS)-1:0] vic_snp_sent_vic,
    input  wire [           VICTIMS-1:0] vic_recalling,
    input  wire [           VICTIMS-1:0] vic_collecting,
    input  wire [         LINE_BUFS-1:0] lb_held,
    input  wire [         LINE_BUFS-1:0] lb_acking,
    input  wire [LINE_BUFS*`CVH_CORE_W-1:0] lb_src,

    // Snoop channel
    output wire                     m_snp_valid,
    input  wire                     m_snp_ready,
    output wire [`CVH_SNP_OP_W-1:0] m_snp_opcode,
    output wire [    `CVH_PA_W-1:0] m_snp_addr,
    output wire [   `CVH_CORES-1:0] m_snp_targets,
    output wire [  `CVH_HTID_W-1:0] m_snp_htid,
    output wire [  `CVH_CORE_W-1:0] m_snp_fwd_core,
    output wire [   `CVH_TXN_W-1:0] m_snp_fwd_txn,

    // Response channel
    input  wire                                    s_rsp_valid,
    output wire                                    s_rsp_ready,
    input  wire [              `CVH_RSP_SLOTS-1:0] s_rsp_slot_valid,
    input  wire [`CVH_RSP_SLOTS*`CVH_RSP_OP_W-1:0] s_rsp_opcode,
    input  wire [  `CVH_RSP_SLOTS*`CVH_HTID_W-1:0] s_rsp_htid,
    input  wire [  `CVH_RSP_SLOTS*`CVH_CORE_W-1:0] s_rsp_src,
    output wire                                    s_rsp_crd,

    // Decoded responses, one cycle after the transfer
    output wire [                  `CVH_RSP_SLOTS-1:0] rsp_valid,
    output wire [                  `CVH_RSP_SLOTS-1:0] rsp_fwded,
    output wire [                  `CVH_RSP_SLOTS-1:0] ack_valid,
    output wire [ `CVH_RSP_SLOTS*$clog2(TRACKERS)-1:0] rsp_trk,
    output wire [      `CVH_RSP_SLOTS*`CVH_CORE_W-1:0] rsp_src,
    output wire [                  `CVH_RSP_SLOTS-1:0] lb_ack_valid,
    output wire [`CVH_RSP_SLOTS*$clog2(LINE_BUFS)-1:0] lb_ack_buf,
    output wire [                  `CVH_RSP_SLOTS-1:0] vic_rsp_valid,
    output wire [  `CVH_RSP_SLOTS*$clog2(VICTIMS)-1:0] vic_rsp_vic,
    output wire [      `CVH_RSP_SLOTS*`CVH_CORE_W-1:0] vic_rsp_src,
    output wire [                                 1:0] proto_err_count,
    output wire [                                 3:0] proto_err_code,
    output wire                                        proto_err_named,
    output wire [                     `CVH_HTID_W-1:0] proto_err_htid,

    // Victim entries whose snoop is SnpInvalidateSet rather than SnpRecall,
    // and the line it names
    input wire [  VICTIMS-1:0] vic_snp_inv_set,
    input wire [`CVH_LA_W-1:0] inv_set_la
);

  localparam TRK_W = $clog2(TRACKERS);
  localparam VIC_W = $clog2(VICTIMS);
  localparam LB_W = $clog2(LINE_BUFS);
  localparam OUT_W = (VIC_W > TRK_W) ? VIC_W : TRK_W;
  localparam RSP_W = (LB_W > OUT_W) ? LB_W : OUT_W;
  localparam SLOTS = `CVH_RSP_SLOTS;
  localparam CRD_W = $clog2(`CVH_CRD_RSP + 1);

  // ==========================================================================
  // Snoop pick
  // ==========================================================================

  // A tracker or victim entry stays out of its arbiter from its pick until
  // its sent pulse, because its request flag only drops on the edge after.
  reg             pick_valid_reg;
  reg [TRK_W-1:0] pick_trk_reg;
  reg             vpick_valid_reg;
  reg [VIC_W-1:0] vpick_vic_reg;
  reg             out_valid_reg;
  reg             out_vic_reg;
  reg [OUT_W-1:0] out_trk_reg;
  reg             vic_last_reg;

  wire                out_is_trk = out_valid_reg && !out_vic_reg;
  wire                out_is_vic = out_valid_reg && out_vic_reg;
  wire [TRACKERS-1:0] pick_mask = {{(TRACKERS - 1) {1'b0}}, pick_valid_reg} << pick_trk_reg;
  wire [TRACKERS-1:0] out_mask = {{(TRACKERS - 1) {1'b0}}, out_is_trk} << out_trk_reg;
  wire [TRACKERS-1:0] arb_req = trk_snp_req & ~pick_mask & ~out_mask;
  wire [ VICTIMS-1:0] vpick_mask = {{(VICTIMS - 1) {1'b0}}, vpick_valid_reg} << vpick_vic_reg;
  wire [ VICTIMS-1:0] vout_mask = {{(VICTIMS - 1) {1'b0}}, out_is_vic} << out_trk_reg;
  wire [ VICTIMS-1:0] varb_req = vic_snp_req & ~vpick_mask & ~vout_mask;

  wire                arb_valid;
  wire                varb_valid;
  // verilator lint_off UNUSEDSIGNAL
  // Only the index of the grant is used.
  wire [TRACKERS-1:0] arb_grant;
  wire [ VICTIMS-1:0] varb_grant;
  // verilator lint_on UNUSEDSIGNAL
  wire [   TRK_W-1:0] arb_idx;
  wire [   VIC_W-1:0] varb_idx;

  // Tracker and recall snoops alternate when both wait
  wire                out_open = !out_valid_reg || m_snp_ready;
  wire                both = pick_valid_reg && vpick_valid_reg;
  wire                take_trk = out_open && pick_valid_reg && (!both || vic_last_reg);
  wire                take_vic = out_open && vpick_valid_reg && (!both || !vic_last_reg);
  wire                pick_open = !pick_valid_reg || take_trk;
  wire                pick_load = arb_valid && pick_open;
  wire                vpick_open = !vpick_valid_reg || take_vic;
  wire                vpick_load = varb_valid && vpick_open;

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

  cvh_rr_arb #(
      .N(VICTIMS)
  ) u_vic_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (varb_req),
      .advance    (vpick_load),
      .grant_valid(varb_valid),
      .grant      (varb_grant),
      .grant_idx  (varb_idx)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      pick_valid_reg  <= 1'b0;
      vpick_valid_reg <= 1'b0;
      vic_last_reg    <= 1'b0;
    end else begin
      if (pick_open) begin
        pick_valid_reg <= arb_valid;
      end
      if (vpick_open) begin
        vpick_valid_reg <= varb_valid;
      end
      if (both && (take_trk || take_vic)) begin
        vic_last_reg <= take_vic;
      end
    end
  end

  always @(posedge clk) begin
    if (pick_open) begin
      pick_trk_reg <= arb_idx;
    end
    if (vpick_open) begin
      vpick_vic_reg <= varb_idx;
    end
  end

  // The recall line and targets are read for the entry the pick register
  // will hold
  assign vic_snp_rd_vic = vpick_open ? varb_idx : vpick_vic_reg;

  // ==========================================================================
  // Snoop output register
  // ==========================================================================

  reg [`CVH_SNP_OP_W-1:0] out_opcode_reg;
  reg [    `CVH_LA_W-1:0] out_la_reg;
  reg [   `CVH_CORES-1:0] out_targets_reg;
  reg [  `CVH_CORE_W-1:0] out_fwd_core_reg;
  reg [   `CVH_TXN_W-1:0] out_fwd_txn_reg;

  wire                    vic_inv_set = vic_snp_inv_set[vpick_vic_reg];

  always @(posedge clk) begin
    if (!rst_n) begin
      out_valid_reg <= 1'b0;
      out_vic_reg   <= 1'b0;
    end else if (take_vic) begin
      out_valid_reg <= 1'b1;
      out_vic_reg   <= 1'b1;
    end else if (out_open) begin
      out_valid_reg <= take_trk;
      out_vic_reg   <= 1'b0;
    end
  end

  // Snoop fields, read only with out_valid_reg
  always @(posedge clk) begin
    if (take_vic) begin
      out_trk_reg      <= {{(OUT_W - VIC_W) {1'b0}}, vpick_vic_reg};
      out_opcode_reg   <= vic_inv_set ? `CVH_SNP_INV_SET : `CVH_SNP_RECALL;
      out_la_reg       <= vic_inv_set ? inv_set_la : vic_snp_rd_la;
      out_targets_reg  <= vic_inv_set ? {`CVH_CORES{1'b1}} : vic_snp_rd_targets;
      out_fwd_core_reg <= {`CVH_CORE_W{1'b0}};
      out_fwd_txn_reg  <= {`CVH_TXN_W{1'b0}};
    end else if (take_trk) begin
      out_trk_reg      <= {{(OUT_W - TRK_W) {1'b0}}, pick_trk_reg};
      out_opcode_reg   <= trk_snp_op[pick_trk_reg*`CVH_SNP_OP_W+:`CVH_SNP_OP_W];
      out_la_reg       <= trk_la[pick_trk_reg*`CVH_LA_W+:`CVH_LA_W];
      out_targets_reg  <= trk_snp_targets[pick_trk_reg*`CVH_CORES+:`CVH_CORES];
      out_fwd_core_reg <= trk_src[pick_trk_reg*`CVH_CORE_W+:`CVH_CORE_W];
      out_fwd_txn_reg  <= trk_txn[pick_trk_reg*`CVH_TXN_W+:`CVH_TXN_W];
    end
  end

  assign m_snp_valid        = out_valid_reg;
  assign m_snp_opcode       = out_opcode_reg;
  assign m_snp_addr         = {out_la_reg, {`CVH_LINE_OFS_W{1'b0}}};
  assign m_snp_targets      = out_targets_reg;
  assign m_snp_htid         = {out_vic_reg ? `CVH_HTID_VIC : `CVH_HTID_TRK,
                               {(`CVH_HTID_W - 2 - OUT_W) {1'b0}}, out_trk_reg};
  assign m_snp_fwd_core     = out_fwd_core_reg;
  assign m_snp_fwd_txn      = out_fwd_txn_reg;

  assign snp_sent_valid     = out_is_trk && m_snp_ready;
  assign snp_sent_trk       = out_trk_reg[TRK_W-1:0];
  assign vic_snp_sent_valid = out_is_vic && m_snp_ready;
  assign vic_snp_sent_vic   = out_trk_reg[VIC_W-1:0];

  // ==========================================================================
  // Response credits
  // ==========================================================================

  reg              ready_reg;
  reg  [CRD_W-1:0] crd_owed_reg;
  reg              crd_reg;

  wire             rsp_accept = s_rsp_valid && ready_reg;
  wire             crd_give = (crd_owed_reg != {CRD_W{1'b0}});

  always @(posedge clk) begin
    if (!rst_n) begin
      ready_reg    <= 1'b0;
      crd_owed_reg <= {CRD_W{1'b0}};
      crd_reg      <= 1'b0;
    end else begin
      if (!ready_reg && init_done) begin
        ready_reg    <= 1'b1;
        crd_owed_reg <= `CVH_CRD_RSP;
      end else begin
        crd_owed_reg <= crd_owed_reg + {{(CRD_W - 1) {1'b0}}, rsp_accept}
                                     - {{(CRD_W - 1) {1'b0}}, crd_give};
      end
      crd_reg <= crd_give;
    end
  end

  assign s_rsp_ready = ready_reg;
  assign s_rsp_crd   = crd_reg;

  // ==========================================================================
  // Response decode
  // ==========================================================================

  reg     [        SLOTS-1:0] rsp_valid_next;
  reg     [        SLOTS-1:0] rsp_fwded_next;
  reg     [        SLOTS-1:0] ack_valid_next;
  reg     [  SLOTS*RSP_W-1:0] rsp_idx_next;
  reg     [        SLOTS-1:0] vic_rsp_valid_next;
  reg     [        SLOTS-1:0] lb_ack_valid_next;
  reg     [              1:0] proto_err_next;
  reg     [              3:0] proto_code_next;
  reg                         proto_named_next;
  reg     [  `CVH_HTID_W-1:0] proto_htid_next;

  reg     [  `CVH_HTID_W-1:0] slot_htid;
  reg     [`CVH_RSP_OP_W-1:0] slot_opcode;
  reg                         slot_take;
  reg                         slot_to_trk;
  reg                         slot_to_vic;
  reg                         slot_to_lb;
  reg                         slot_trk_known;
  reg                         slot_vic_known;
  reg                         slot_lb_known;
  reg                         slot_lb_held;
  reg                         slot_lb_acking;
  reg                         slot_lb_req;
  reg                         slot_vic_recall;
  reg                         slot_vic_open;
  reg                         slot_first;

  integer                     j;
  always @* begin
    rsp_valid_next = {SLOTS{1'b0}};
    rsp_fwded_next = {SLOTS{1'b0}};
    ack_valid_next = {SLOTS{1'b0}};
    rsp_idx_next = {(SLOTS * RSP_W) {1'b0}};
    vic_rsp_valid_next = {SLOTS{1'b0}};
    lb_ack_valid_next = {SLOTS{1'b0}};
    proto_err_next = 2'd0;
    proto_code_next = 4'd3;
    proto_named_next = 1'b0;
    proto_htid_next = {`CVH_HTID_W{1'b0}};
    for (j = 0; j < SLOTS; j = j + 1) begin
      slot_htid = s_rsp_htid[j*`CVH_HTID_W+:`CVH_HTID_W];
      slot_opcode = s_rsp_opcode[j*`CVH_RSP_OP_W+:`CVH_RSP_OP_W];
      slot_take = rsp_accept && s_rsp_slot_valid[j];
      slot_to_trk = (slot_htid[`CVH_HTID_KIND] == `CVH_HTID_TRK);
      slot_to_vic = (slot_htid[`CVH_HTID_KIND] == `CVH_HTID_VIC);
      slot_to_lb = (slot_htid[`CVH_HTID_KIND] == `CVH_HTID_LB);
      // An htid past the last entry of a reduced slice names a free entry
      slot_trk_known = ({1'b0, slot_htid[`CVH_TRK_W-1:0]} < TRACKERS[`CVH_TRK_W:0]);
      slot_vic_known = ({1'b0, slot_htid[`CVH_VIC_W-1:0]} < VICTIMS[`CVH_VIC_W:0]);
      slot_lb_known = ({1'b0, slot_htid[`CVH_LB_W-1:0]} < LINE_BUFS[`CVH_LB_W:0]);
      slot_lb_held = slot_lb_known && lb_held[slot_htid[LB_W-1:0]];
      slot_lb_acking = slot_lb_known && lb_acking[slot_htid[LB_W-1:0]];
      slot_lb_req = (lb_src[slot_htid[LB_W-1:0]*`CVH_CORE_W+:`CVH_CORE_W]
                     == s_rsp_src[j*`CVH_CORE_W+:`CVH_CORE_W]);
      slot_vic_recall = slot_vic_known && vic_recalling[slot_htid[VIC_W-1:0]];
      slot_vic_open = slot_vic_known && ((slot_vic_recall && !vic_snp_req[slot_htid[VIC_W-1:0]])
                      || vic_collecting[slot_htid[VIC_W-1:0]]);
      rsp_idx_next[j*RSP_W+:RSP_W] = slot_htid[RSP_W-1:0];

      // The record takes every field from the first refused slot
      slot_first = (proto_err_next == 2'd0);
      if (slot_take && slot_to_trk && !slot_trk_known) begin
        proto_err_next = proto_err_next + 2'd1;
        if (slot_first) begin
          proto_code_next  = 4'd4;
          proto_named_next = 1'b0;
        end
      end else if (slot_take && slot_to_trk) begin
        case (slot_opcode)
          `CVH_RSP_COMP_ACK: ack_valid_next[j] = 1'b1;
          `CVH_RSP_SNP_RESP: rsp_valid_next[j] = 1'b1;
          `CVH_RSP_SNP_FWDED: begin
            rsp_valid_next[j] = 1'b1;
            rsp_fwded_next[j] = 1'b1;
          end
          default:           proto_err_next = proto_err_next + 2'd1;
        endcase
      end

      // Only SnpResp answers SnpRecall. A SnpRespFwded is still counted, so
      // that the entry finishes. A response to an entry whose SnpRecall has
      // not gone out is dropped here and never reaches the recall counts. No
      // victim entry expects a CompAck, and only opcode 3 is recorded as code 3.
      if (slot_take && slot_to_vic) begin
        case (slot_opcode)
          `CVH_RSP_SNP_RESP: begin
            vic_rsp_valid_next[j] = slot_vic_open;
            if (!slot_vic_open) begin
              proto_err_next = proto_err_next + 2'd1;
              if (slot_first) begin
                proto_code_next = slot_vic_recall ? 4'd5 : 4'd4;
              end
            end
          end
          `CVH_RSP_SNP_FWDED: begin
            vic_rsp_valid_next[j] = slot_vic_open;
            proto_err_next        = proto_err_next + 2'd1;
            if (slot_first) begin
              proto_code_next = slot_vic_recall ? 4'd5 : 4'd4;
            end
          end
          `CVH_RSP_COMP_ACK: begin
            proto_err_next = proto_err_next + 2'd1;
            if (slot_first) begin
              proto_code_next = slot_vic_recall ? 4'd5 : 4'd4;
            end
          end
          default:           proto_err_next = proto_err_next + 2'd1;
        endcase
      end

      // A line buffer takes only the CompAck of its CompData, from the core
      // the CompData went to. A refusal by a held buffer names the buffer.
      if (slot_take && slot_to_lb) begin
        lb_ack_valid_next[j] = (slot_opcode == `CVH_RSP_COMP_ACK) && slot_lb_acking && slot_lb_req;
        if (!lb_ack_valid_next[j]) begin
          proto_err_next = proto_err_next + 2'd1;
          if (slot_first) begin
            proto_code_next  = (slot_opcode > `CVH_RSP_SNP_FWDED) ? 4'd3 : slot_lb_held ? 4'd5 : 4'd4;
            proto_named_next = (slot_opcode <= `CVH_RSP_SNP_FWDED) && slot_lb_held;
            proto_htid_next  = slot_htid;
          end
        end
      end

      // No entry of the slice answers to htid kind 3
      if (slot_take && !slot_to_trk && !slot_to_vic && !slot_to_lb) begin
        proto_err_next = proto_err_next + 2'd1;
        if (slot_first) begin
          proto_code_next  = 4'd4;
          proto_named_next = 1'b0;
        end
      end
    end
  end

  reg [      SLOTS-1:0] rsp_valid_reg;
  reg [      SLOTS-1:0] rsp_fwded_reg;
  reg [      SLOTS-1:0] ack_valid_reg;
  reg [SLOTS*RSP_W-1:0] rsp_idx_reg;
  reg [      SLOTS-1:0] vic_rsp_valid_reg;
  reg [      SLOTS-1:0] lb_ack_valid_reg;
  reg [            1:0] proto_err_reg;
  reg [            3:0] proto_code_reg;
  reg                   proto_named_reg;
  reg [`CVH_HTID_W-1:0] proto_htid_reg;
  reg [SLOTS*`CVH_CORE_W-1:0] rsp_src_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      rsp_valid_reg <= {SLOTS{1'b0}};
      rsp_fwded_reg <= {SLOTS{1'b0}};
      ack_valid_reg <= {SLOTS{1'b0}};
      vic_rsp_valid_reg <= {SLOTS{1'b0}};
      lb_ack_valid_reg <= {SLOTS{1'b0}};
      proto_err_reg <= 2'd0;
    end else begin
      rsp_valid_reg <= rsp_valid_next;
      rsp_fwded_reg <= rsp_fwded_next;
      ack_valid_reg <= ack_valid_next;
      vic_rsp_valid_reg <= vic_rsp_valid_next;
      lb_ack_valid_reg <= lb_ack_valid_next;
      proto_err_reg <= proto_err_next;
    end
  end

  // Read only with the slot valid bits
  always @(posedge clk) begin
    rsp_idx_reg     <= rsp_idx_next;
    rsp_src_reg     <= s_rsp_src;
    proto_code_reg  <= proto_code_next;
    proto_named_reg <= proto_named_next;
    proto_htid_reg  <= proto_htid_next;
  end

  assign rsp_valid       = rsp_valid_reg;
  assign rsp_fwded       = rsp_fwded_reg;
  assign ack_valid       = ack_valid_reg;
  assign vic_rsp_valid   = vic_rsp_valid_reg;
  assign vic_rsp_src     = rsp_src_reg;
  assign lb_ack_valid    = lb_ack_valid_reg;
  assign proto_err_count = proto_err_reg;
  assign proto_err_code  = proto_code_reg;
  assign proto_err_named = proto_named_reg;
  assign proto_err_htid  = proto_htid_reg;
  assign rsp_src         = rsp_src_reg;

  // Entry number of each slot, for the kind the slot names
  genvar s;
  generate
    for (s = 0; s < SLOTS; s = s + 1) begin : g_rsp_index
      assign rsp_trk[s*TRK_W+:TRK_W]     = rsp_idx_reg[s*RSP_W+:TRK_W];
      assign vic_rsp_vic[s*VIC_W+:VIC_W] = rsp_idx_reg[s*RSP_W+:VIC_W];
      assign lb_ack_buf[s*LB_W+:LB_W]    = rsp_idx_reg[s*RSP_W+:LB_W];
    end
  endgenerate

endmodule
