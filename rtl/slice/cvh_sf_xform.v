// ============================================================================
// cvh_sf_xform.v
// Snoop-filter transition for one lookup
// ============================================================================
`include "cvh_defs.vh"

module cvh_sf_xform #(
    parameter TAG_W = 26
) (
    input  wire [                            `CVH_REQ_OP_W-1:0] opcode,
    input  wire [                              `CVH_CORE_W-1:0] src,
    input  wire [                                    TAG_W-1:0] tag,
    input  wire                                                 hit,
    input  wire                                                 alloc_ok,
    input  wire                                                 victim_ok,
    input  wire                                                 entry_ok,
    input  wire                                                 recall_hit,
    input  wire                                                 uncorr,
    input  wire [                             `CVH_STATE_W-1:0] hit_state,
    input  wire [                               `CVH_CORES-1:0] hit_presence,
    input  wire [                              `CVH_CORE_W-1:0] hit_fwd,
    input  wire                                                 r_in_p,
    input  wire                                                 pr_empty,
    input  wire [                               `CVH_CORES-1:0] lowest_bit,
    input  wire [                              `CVH_CORE_W-1:0] lowest_idx,
    input  wire                                                 fwd_other,
    output wire                                                 wait_way,
    output wire                                                 wait_free,
    output wire                                                 wait_recall,
    output wire                                                 recall,
    output wire                                                 hold_way,
    output reg                                                  write_entry,
    output wire [`CVH_CORE_W+`CVH_CORES+`CVH_STATE_W+TAG_W-1:0] new_entry,
    output wire                                                 grant,
    output reg                                                  snp_valid,
    output reg  [                            `CVH_SNP_OP_W-1:0] snp_op,
    output reg  [                               `CVH_CORES-1:0] snp_targets,
    output reg                                                  fwd_valid,
    output reg  [                              `CVH_CORE_W-1:0] fwd_core,
    output reg                                                  rd_now,
    output reg                                                  rd_nofwd,
    output reg  [                                          1:0] reply,
    output reg  [                            `CVH_GSTATE_W-1:0] gstate,
    output reg                                                  dirty,
    output reg                                                  need_ack
);

  localparam CORES = `CVH_CORES;
  localparam CORE_W = `CVH_CORE_W;
  localparam STATE_W = `CVH_STATE_W;
  localparam ENTRY_W = CORE_W + CORES + STATE_W + TAG_W;

  // Reply to the requester
  localparam [1:0] REPLY_DATA = 2'd0;
  localparam [1:0] REPLY_UPGRADE = 2'd1;
  localparam [1:0] REPLY_COMP = 2'd2;
  localparam [1:0] REPLY_WDATA_GO = 2'd3;

  // ==========================================================================
  // Holders
  // ==========================================================================

  wire [ CORES-1:0] one = {{(CORES - 1) {1'b0}}, 1'b1};
  wire [ CORES-1:0] src_bit = one << src;
  wire [ CORES-1:0] fwd_bit = one << hit_fwd;
  wire [ CORES-1:0] others = hit_presence & ~src_bit;

  // The forwarder of an exclusive request is F in state O when F is another
  // holder, and otherwise the lowest other holder. A former forwarder that asks
  // again has dropped a clean copy, so any holder may forward.
  wire [ CORES-1:0] exclusive_bit = fwd_other ? fwd_bit : lowest_bit;
  wire [CORE_W-1:0] exclusive_idx = fwd_other ? hit_fwd : lowest_idx;
  wire [ CORES-1:0] inv_targets = others & ~exclusive_bit;

  // ==========================================================================
  // Request decode
  // ==========================================================================

  wire              is_read_shared = (opcode == `CVH_REQ_READ_SHARED);
  wire              is_read_unique = (opcode == `CVH_REQ_READ_UNIQUE);
  wire              is_make_unique = (opcode == `CVH_REQ_MAKE_UNIQUE);
  wire              is_write_back = (opcode == `CVH_REQ_WRITE_BACK);
  wire              is_evict = (opcode == `CVH_REQ_EVICT);

  // Operations executed at the home
  wire              is_atomic = (opcode == `CVH_REQ_ATOMIC);
  wire              is_io_read = (opcode == `CVH_REQ_IO_READ);
  wire              is_io_write = (opcode == `CVH_REQ_IO_WRITE);
  wire              is_io_full = (opcode == `CVH_REQ_IO_WRITE_FULL);

  wire              allocating = is_read_shared || is_read_unique || is_make_unique;
  wire              upgrade = is_make_unique && hit && r_in_p;
  wire              exclusive = (is_read_unique || is_make_unique) && !upgrade;

  // Lookup found I, or no holder besides the requester
  wire              no_other = !hit || pr_empty;

  // A miss with no invalid way that is free takes a victim, which needs a free
  // recall entry. A line still being recalled is not looked up at all.
  wire              need_way = allocating && !hit && !alloc_ok;
  wire              blocked = uncorr || recall_hit;

  // A set with an uncorrectable entry is parked for recovery, which the
  // caller reports, so it waits for nothing here.
  assign wait_way    = !blocked && need_way && !victim_ok;
  assign wait_recall = !uncorr && recall_hit;
  assign wait_free   = !blocked && need_way && victim_ok && !entry_ok;
  assign recall      = !blocked && need_way && victim_ok && entry_ok;

  wire skip = uncorr || wait_way || wait_recall || wait_free;

  assign grant = exclusive && no_other && !skip;

  // ==========================================================================
  // Transaction table
  // ==========================================================================

  reg [STATE_W-1:0] new_state;
  reg [  CORES-1:0] new_presence;
  reg [ CORE_W-1:0] new_fwd;

  always @* begin
    write_entry  = 1'b0;
    new_state    = hit ? hit_state : `CVH_SF_I;
    new_presence = hit_presence;
    new_fwd      = hit_fwd;
    snp_valid    = 1'b0;
    snp_op       = `CVH_SNP_SHARED_FWD;
    snp_targets  = {CORES{1'b0}};
    fwd_valid    = 1'b0;
    fwd_core     = exclusive_idx;
    rd_now       = 1'b0;
    rd_nofwd     = 1'b0;
    reply        = REPLY_COMP;
    gstate       = `CVH_GSTATE_I;
    dirty        = 1'b0;
    need_ack     = 1'b0;

    if (skip) begin
      reply = REPLY_COMP;

      // ReadShared
    end else if (is_read_shared) begin
      write_entry  = 1'b1;
      reply        = REPLY_DATA;
      need_ack     = 1'b1;
      new_presence = hit_presence | src_bit;
      if (no_other) begin
        rd_now       = 1'b1;
        gstate       = `CVH_GSTATE_E;
        new_state    = `CVH_SF_U;
        new_presence = src_bit;
        new_fwd      = {CORE_W{1'b0}};
      end else if (hit_state == `CVH_SF_O && hit_fwd == src) begin
        rd_now = 1'b1;
        gstate = `CVH_GSTATE_S;
      end else begin
        rd_nofwd  = 1'b1;
        gstate    = `CVH_GSTATE_S;
        snp_valid = 1'b1;
        snp_op    = `CVH_SNP_SHARED_FWD;
        case (hit_state)
          `CVH_SF_U: begin
            snp_targets = lowest_bit;
            new_state   = `CVH_SF_O;
            new_fwd     = lowest_idx;
          end
          `CVH_SF_O: begin
            snp_targets = fwd_bit;
          end
          default: begin
            snp_targets = lowest_bit;
            new_fwd     = {CORE_W{1'b0}};
          end
        endcase
      end

      // MakeUnique from a holder
    end else if (upgrade) begin
      write_entry  = 1'b1;
      reply        = REPLY_UPGRADE;
      gstate       = `CVH_GSTATE_E;
      dirty        = (hit_state == `CVH_SF_O);
      need_ack     = 1'b1;
      snp_valid    = !pr_empty;
      snp_op       = `CVH_SNP_INVALIDATE;
      snp_targets  = others;
      new_state    = `CVH_SF_U;
      new_presence = src_bit;
      new_fwd      = {CORE_W{1'b0}};

      // ReadUnique, and MakeUnique from a core not in P
    end else if (exclusive) begin
      write_entry  = 1'b1;
      reply        = REPLY_DATA;
      gstate       = `CVH_GSTATE_E;
      need_ack     = 1'b1;
      new_state    = `CVH_SF_U;
      new_presence = src_bit;
      new_fwd      = {CORE_W{1'b0}};
      if (no_other) begin
        rd_now = 1'b1;
      end else begin
        rd_nofwd    = 1'b1;
        snp_valid   = |inv_targets;
        snp_op      = `CVH_SNP_INVALIDATE;
        snp_targets = inv_targets;
        fwd_valid   = 1'b1;
      end

      // WriteBack, stale unless U or O with R in P
    end else if (is_write_back) begin
      if (hit && r_in_p && (hit_state == `CVH_SF_U || hit_state == `CVH_SF_O)) begin
        write_entry  = 1'b1;
        reply        = REPLY_WDATA_GO;
        new_state    = (hit_state == `CVH_SF_U || pr_empty) ? `CVH_SF_I : `CVH_SF_S;
        new_presence = others;
        new_fwd      = {CORE_W{1'b0}};
      end

      // Evict, stale unless R in P
    end else if (is_evict) begin
      if (hit && r_in_p) begin
        write_entry  = 1'b1;
        new_presence = others;
        if (pr_empty) begin
          new_state = `CVH_SF_I;
        end else if (hit_state == `CVH_SF_O && hit_fwd == src) begin
          new_state = `CVH_SF_S;
          new_fwd   = {CORE_W{1'b0}};
        end
      end

      // Far atomic and I/O writes: every holder is snooped and the entry goes
      // to I. The line comes from the first SnpRespData, else from memory. A
      // full write needs no old line.
    end else if (is_atomic || is_io_write || is_io_full) begin
      reply    = REPLY_DATA;
      need_ack = 1'b0;
      if (hit) begin
        write_entry = 1'b1;
        new_state   = `CVH_SF_I;
        snp_valid   = |hit_presence;
        snp_op      = is_io_full ? `CVH_SNP_INVALIDATE : `CVH_SNP_UNIQUE;
        snp_targets = hit_presence;
        rd_nofwd    = !is_io_full;
      end else begin
        rd_now = !is_io_full;
      end

      // I/O read: a copy from the U holder or from F, else memory
    end else if (is_io_read) begin
      reply    = REPLY_DATA;
      need_ack = 1'b0;
      if (hit && (hit_state == `CVH_SF_U)) begin
        snp_valid   = 1'b1;
        snp_op      = `CVH_SNP_COPY;
        snp_targets = hit_presence;
        rd_nofwd    = 1'b1;
      end else if (hit && (hit_state == `CVH_SF_O)) begin
        snp_valid   = 1'b1;
        snp_op      = `CVH_SNP_COPY;
        snp_targets = fwd_bit;
        rd_nofwd    = 1'b1;
      end else begin
        rd_now = 1'b1;
      end
    end
  end

  // An entry that goes to I is cleared whole
  assign new_entry = (new_state == `CVH_SF_I) ? {ENTRY_W{1'b0}} :
      {new_fwd, new_presence, new_state, tag};
  assign hold_way = !skip && (hit || allocating) && (new_state != `CVH_SF_I);

endmodule
