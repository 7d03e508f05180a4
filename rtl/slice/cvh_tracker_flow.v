// ============================================================================
// cvh_tracker_flow.v
// Per-entry service flags after the lookup result
// ============================================================================
`include "cvh_defs.vh"

module cvh_tracker_flow #(
    parameter TRACKERS = 64
) (
    input wire clk,
    input wire rst_n,

    // Entry lifetime
    input wire                        alloc_valid,
    input wire [$clog2(TRACKERS)-1:0] alloc_trk,
    input wire                        rel_valid,
    input wire [$clog2(TRACKERS)-1:0] rel_trk,

    // Lookup result
    input wire                        res_valid,
    input wire [$clog2(TRACKERS)-1:0] res_trk,
    input wire                        res_wait,
    input wire                        res_snp_valid,
    input wire [   `CVH_SNP_OP_W-1:0] res_snp_op,
    input wire [      `CVH_CORES-1:0] res_snp_targets,
    input wire                        res_fwd_valid,
    input wire [     `CVH_CORE_W-1:0] res_fwd_core,
    input wire [                 1:0] res_grant,
    input wire                        res_rd_now,
    input wire                        res_rd_nofwd,
    input wire [                 1:0] res_reply,
    input wire [   `CVH_GSTATE_W-1:0] res_gstate,
    input wire                        res_dirty,
    input wire                        res_need_ack,

    // Service pulses
    input wire                                       snp_sent_valid,
    input wire [               $clog2(TRACKERS)-1:0] snp_sent_trk,
    input wire [                 `CVH_RSP_SLOTS-1:0] rsp_valid,
    input wire [                 `CVH_RSP_SLOTS-1:0] rsp_fwded,
    input wire [                 `CVH_RSP_SLOTS-1:0] ack_valid,
    input wire [`CVH_RSP_SLOTS*$clog2(TRACKERS)-1:0] rsp_trk,
    input wire [     `CVH_RSP_SLOTS*`CVH_CORE_W-1:0] rsp_src,
    input wire                                       drsp_valid,
    input wire [               $clog2(TRACKERS)-1:0] drsp_trk,
    input wire [                    `CVH_CORE_W-1:0] drsp_src,
    input wire                                       dfirst_valid,
    input wire [               $clog2(TRACKERS)-1:0] dfirst_trk,
    input wire [                    `CVH_CORE_W-1:0] dfirst_src,
    output wire                                      dfirst_taken,
    input wire                                       rd_issue_valid,
    input wire [               $clog2(TRACKERS)-1:0] rd_issue_trk,
    input wire                                       rd_done_valid,
    input wire [               $clog2(TRACKERS)-1:0] rd_done_trk,
    input wire                                       msg_sent_valid,
    input wire [               $clog2(TRACKERS)-1:0] msg_sent_trk,
    input wire                                       fg_sent_valid,
    input wire [               $clog2(TRACKERS)-1:0] fg_sent_trk,
    input wire                                       wdata_done_valid,
    input wire [               $clog2(TRACKERS)-1:0] wdata_done_trk,

    // Operations executed at the home
    input  wire [TRACKERS-1:0] home,
    input  wire [TRACKERS-1:0] home_hold,
    output wire [TRACKERS-1:0] rsp_done,

    // Flags and fields
    output wire [ TRACKERS*`CVH_GSTATE_W-1:0] trk_gstate,
    output wire [               TRACKERS-1:0] trk_dirty,
    output wire [               TRACKERS-1:0] trk_snp_req,
    output wire [ TRACKERS*`CVH_SNP_OP_W-1:0] trk_snp_op,
    output wire [    TRACKERS*`CVH_CORES-1:0] trk_snp_targets,
    output wire [               TRACKERS-1:0] trk_rd_req,
    output wire [               TRACKERS-1:0] trk_msg_req,
    output wire [TRACKERS*`CVH_MRSP_OP_W-1:0] trk_msg_op,
    output wire [               TRACKERS-1:0] done,
    output wire [               TRACKERS-1:0] ack_only,
    output wire [               TRACKERS-1:0] handoff,
    output wire [               TRACKERS-1:0] need_ack,
    output wire [             TRACKERS*6-1:0] wait_flags,

    // Answers and CompAcks refused
    output reg  [         `CVH_RSP_SLOTS-1:0] rsp_refused,
    output reg  [         `CVH_RSP_SLOTS-1:0] ack_refused,
    output reg                                drsp_refused
);

  localparam TRK_W = $clog2(TRACKERS);
  localparam CORES = `CVH_CORES;
  localparam CORE_W = `CVH_CORE_W;
  localparam SOP_W = `CVH_SNP_OP_W;
  localparam MOP_W = `CVH_MRSP_OP_W;
  localparam GS_W = `CVH_GSTATE_W;
  localparam SLOTS = `CVH_RSP_SLOTS;

  localparam [1:0] GRANT_NOW = 2'd1;
  localparam [1:0] GRANT_LATER = 2'd2;
  localparam [1:0] REPLY_UPGRADE = 2'd1;
  localparam [1:0] REPLY_COMP = 2'd2;
  localparam [1:0] REPLY_WRITE = 2'd3;

  // ==========================================================================
  // Answer sources
  // ==========================================================================

  localparam [CORES-1:0] CORE_ONE = {{(CORES - 1) {1'b0}}, 1'b1};

  wire    [          CORES-1:0] res_fwd_target = CORE_ONE << res_fwd_core;

  // Senders one-hot, shared by every entry
  reg     [    SLOTS*CORES-1:0] rsp_from;
  wire    [          CORES-1:0] drsp_from = CORE_ONE << drsp_src;
  wire    [          CORES-1:0] dfirst_from = CORE_ONE << dfirst_src;

  // A SnpRespData is judged at the intake of its first beat, which the snoop
  // data buffer obeys, and takes effect with its drsp pulse at the intake of
  // its second beat, which may come after idle cycles. The verdict is held
  // until that pulse. A taken one holds its core's answer, and a refused one
  // is vetoed at its drsp pulse even if the core owes an answer by that time.
  reg                           dheld_valid_reg;
  reg     [          TRK_W-1:0] dheld_trk_reg;
  reg     [         CORE_W-1:0] dheld_src_reg;
  reg                           dveto_reg;

  // A second answer from one core to one entry is refused and clears
  // nothing, s_rsp slot 0 first, then slot 1, then the first beat of s_dat.
  // An s_rsp answer after a taken first beat is refused up to and with its
  // drsp pulse. The compares need no entry state.
  reg     [          SLOTS-1:0] rsp_twice;
  reg                           dfirst_twice;
  reg     [          SLOTS-1:0] ack_twice;

  always @* begin : p_twice
    integer a;
    integer b;
    dfirst_twice = drsp_valid && (drsp_trk == dfirst_trk) && (drsp_src == dfirst_src);
    for (a = 0; a < SLOTS; a = a + 1) begin
      rsp_from[a*CORES+:CORES] = CORE_ONE << rsp_src[a*CORE_W+:CORE_W];
      rsp_twice[a] = 1'b0;
      ack_twice[a] = 1'b0;
      for (b = 0; b < a; b = b + 1) begin
        if (rsp_valid[b] && (rsp_trk[b*TRK_W+:TRK_W] == rsp_trk[a*TRK_W+:TRK_W])
            && (rsp_src[b*CORE_W+:CORE_W] == rsp_src[a*CORE_W+:CORE_W])) begin
          rsp_twice[a] = 1'b1;
        end
        if (ack_valid[b] && (rsp_trk[b*TRK_W+:TRK_W] == rsp_trk[a*TRK_W+:TRK_W])) begin
          ack_twice[a] = 1'b1;
        end
      end
      if (dheld_valid_reg && (rsp_trk[a*TRK_W+:TRK_W] == dheld_trk_reg)
          && (rsp_src[a*CORE_W+:CORE_W] == dheld_src_reg)) begin
        rsp_twice[a] = 1'b1;
      end
      if (drsp_valid && !dveto_reg && (rsp_trk[a*TRK_W+:TRK_W] == drsp_trk)
          && (rsp_src[a*CORE_W+:CORE_W] == drsp_src)) begin
        rsp_twice[a] = 1'b1;
      end
      if (rsp_valid[a] && (rsp_trk[a*TRK_W+:TRK_W] == dfirst_trk)
          && (rsp_src[a*CORE_W+:CORE_W] == dfirst_src)) begin
        dfirst_twice = 1'b1;
      end
    end
  end

  // ==========================================================================
  // Flag registers
  // ==========================================================================

  reg     [       TRACKERS-1:0] resolved_reg;
  reg     [       TRACKERS-1:0] snp_req_reg;
  reg     [ TRACKERS*SOP_W-1:0] snp_op_reg;
  reg     [ TRACKERS*CORES-1:0] targets_reg;
  reg     [       TRACKERS-1:0] fwd_pend_reg;
  reg     [TRACKERS*CORE_W-1:0] fwd_core_reg;
  reg     [       TRACKERS-1:0] fwd_seen_reg;
  reg     [       TRACKERS-1:0] rd_wait_reg;
  reg     [       TRACKERS-1:0] rd_req_reg;
  reg     [       TRACKERS-1:0] rd_busy_reg;
  reg     [       TRACKERS-1:0] lb_reg;
  reg     [       TRACKERS-1:0] msg_req_reg;
  reg     [ TRACKERS*MOP_W-1:0] msg_op_reg;
  reg     [       TRACKERS-1:0] upg_wait_reg;
  reg     [       TRACKERS-1:0] comp_wait_reg;
  reg     [       TRACKERS-1:0] wdata_seen_reg;
  reg     [       TRACKERS-1:0] ack_wait_reg;
  reg     [       TRACKERS-1:0] comp_out_reg;
  reg     [       TRACKERS-1:0] fast_wait_reg;
  reg     [  TRACKERS*GS_W-1:0] gstate_reg;
  reg     [       TRACKERS-1:0] dirty_reg;

  reg     [       TRACKERS-1:0] resolved_next;
  reg     [       TRACKERS-1:0] snp_req_next;
  reg     [ TRACKERS*SOP_W-1:0] snp_op_next;
  reg     [ TRACKERS*CORES-1:0] targets_next;
  reg     [       TRACKERS-1:0] fwd_pend_next;
  reg     [TRACKERS*CORE_W-1:0] fwd_core_next;
  reg     [       TRACKERS-1:0] fwd_seen_next;
  reg     [       TRACKERS-1:0] rd_wait_next;
  reg     [       TRACKERS-1:0] fast_wait_next;
  reg     [       TRACKERS-1:0] rd_req_next;
  reg     [       TRACKERS-1:0] rd_busy_next;
  reg     [       TRACKERS-1:0] lb_next;
  reg     [       TRACKERS-1:0] msg_req_next;
  reg     [ TRACKERS*MOP_W-1:0] msg_op_next;
  reg     [       TRACKERS-1:0] upg_wait_next;
  reg     [       TRACKERS-1:0] comp_wait_next;
  reg     [       TRACKERS-1:0] wdata_seen_next;
  reg     [       TRACKERS-1:0] ack_wait_next;
  reg     [       TRACKERS-1:0] comp_out_next;
  reg     [  TRACKERS*GS_W-1:0] gstate_next;
  reg     [       TRACKERS-1:0] dirty_next;

  reg     [       TRACKERS-1:0] all_rsp;
  reg     [ SLOTS*TRACKERS-1:0] rsp_owed;
  reg     [       TRACKERS-1:0] drsp_owed;
  reg     [       TRACKERS-1:0] dfirst_owed;

  // ==========================================================================
  // Next state per entry
  // ==========================================================================

  reg     [          TRK_W-1:0] index;
  reg     [          CORES-1:0] pending;
  reg     [          CORES-1:0] answered;
  reg                           open;
  reg                           hit;
  reg                           ack_hit;
  reg                           fwd_hit;
  reg                           res_hit;
  reg                           fwd_launch;
  integer                       t;
  integer                       j;

  always @* begin
    resolved_next   = resolved_reg;
    snp_req_next    = snp_req_reg;
    snp_op_next     = snp_op_reg;
    targets_next    = targets_reg;
    fwd_pend_next   = fwd_pend_reg;
    fwd_core_next   = fwd_core_reg;
    fwd_seen_next   = fwd_seen_reg;
    rd_wait_next    = rd_wait_reg;
    rd_req_next     = rd_req_reg;
    rd_busy_next    = rd_busy_reg;
    lb_next         = lb_reg;
    fast_wait_next  = fast_wait_reg;
    msg_req_next    = msg_req_reg;
    msg_op_next     = msg_op_reg;
    upg_wait_next   = upg_wait_reg;
    comp_wait_next  = comp_wait_reg;
    wdata_seen_next = wdata_seen_reg;
    ack_wait_next   = ack_wait_reg;
    comp_out_next   = comp_out_reg;
    gstate_next     = gstate_reg;
    dirty_next      = dirty_reg;

    for (t = 0; t < TRACKERS; t = t + 1) begin
      index   = t[TRK_W-1:0];
      pending = targets_reg[t*CORES+:CORES];

      // The targets of the snoop are the cores that owe an answer once it has
      // gone out. An answer from any other core clears nothing.
      open    = resolved_reg[t] && !snp_req_reg[t];

      // Answers naming this entry, up to two on s_rsp and one on s_dat
      answered = {CORES{1'b0}};
      ack_hit  = 1'b0;
      fwd_hit  = 1'b0;
      for (j = 0; j < SLOTS; j = j + 1) begin
        hit = rsp_valid[j] && !rsp_twice[j] && (rsp_trk[j*TRK_W+:TRK_W] == index);
        rsp_owed[j*TRACKERS+t] = hit && open && |(pending & rsp_from[j*CORES+:CORES]);
        if (hit) begin
          answered = answered | rsp_from[j*CORES+:CORES];
        end
        fwd_hit = fwd_hit || (rsp_owed[j*TRACKERS+t] && rsp_fwded[j]);
        ack_hit = ack_hit || (ack_valid[j] && (rsp_trk[j*TRK_W+:TRK_W] == index));
      end
      hit = drsp_valid && !dveto_reg && (drsp_trk == index);
      drsp_owed[t] = hit && open && |(pending & drsp_from);
      dfirst_owed[t] = dfirst_valid && (dfirst_trk == index) && open && |(pending & dfirst_from);
      if (hit) begin
        answered = answered | drsp_from;
      end

      all_rsp[t]  = !snp_req_reg[t] && !fwd_pend_reg[t] && (pending == {CORES{1'b0}});
      res_hit     = res_valid && !res_wait && (res_trk == index);

      // SnpUniqueFwd follows once every first-phase response is in
      fwd_launch  = fwd_pend_reg[t] && !snp_req_reg[t] && (pending == {CORES{1'b0}});

      // Snoops
      if (res_hit) begin
        resolved_next[t]                = 1'b1;
        snp_req_next[t]                 = res_snp_valid || res_fwd_valid;
        fwd_pend_next[t]                = res_snp_valid && res_fwd_valid;
        fwd_core_next[t*CORE_W+:CORE_W] = res_fwd_core;
        if (res_snp_valid) begin
          snp_op_next[t*SOP_W+:SOP_W]  = res_snp_op;
          targets_next[t*CORES+:CORES] = res_snp_targets;
        end else begin
          snp_op_next[t*SOP_W+:SOP_W]  = `CVH_SNP_UNIQUE_FWD;
          targets_next[t*CORES+:CORES] = res_fwd_target & {CORES{res_fwd_valid}};
        end
      end else if (fwd_launch) begin
        snp_req_next[t] = 1'b1;
        fwd_pend_next[t] = 1'b0;
        snp_op_next[t*SOP_W+:SOP_W] = `CVH_SNP_UNIQUE_FWD;
        targets_next[t*CORES+:CORES] = CORE_ONE << fwd_core_reg[t*CORE_W+:CORE_W];
      end else begin
        if (snp_sent_valid && (snp_sent_trk == index)) begin
          snp_req_next[t] = 1'b0;
        end
        if (open) begin
          targets_next[t*CORES+:CORES] = pending & ~answered;
        end
      end
      if (fwd_hit) begin
        fwd_seen_next[t] = 1'b1;
      end

      // Home operations: snoop data stands in for memory
      if (home[t] && drsp_owed[t]) begin
        fwd_seen_next[t] = 1'b1;
      end

      // Memory read and line data
      if (res_hit) begin
        rd_req_next[t]  = res_rd_now;
        rd_wait_next[t] = res_rd_nofwd && !res_rd_now;
      end else if (rd_wait_reg[t] && all_rsp[t]) begin
        rd_wait_next[t] = 1'b0;
        rd_req_next[t]  = !fwd_seen_reg[t];
        if (!fwd_seen_reg[t]) begin
          comp_out_next[t] = 1'b0;
        end
      end else if (rd_issue_valid && (rd_issue_trk == index)) begin
        rd_req_next[t] = 1'b0;
      end
      if (rd_issue_valid && (rd_issue_trk == index)) begin
        rd_busy_next[t] = 1'b1;
      end else if (rd_done_valid && (rd_done_trk == index)) begin
        rd_busy_next[t] = 1'b0;
      end
      // A line read for the requester goes out from its line buffer
      if (rd_issue_valid && (rd_issue_trk == index) && !home[t]) begin
        lb_next[t] = 1'b1;
      end

      // Messages on m_rsp
      if (wdata_done_valid && (wdata_done_trk == index)) begin
        wdata_seen_next[t] = 1'b1;
      end
      if (res_hit) begin
        gstate_next[t*GS_W+:GS_W] = res_gstate;
        dirty_next[t] = res_dirty;
        upg_wait_next[t] = (res_grant != GRANT_LATER) && (res_reply == REPLY_UPGRADE);
        comp_wait_next[t] = (res_grant != GRANT_LATER) && (res_reply == REPLY_WRITE);
        msg_req_next[t] = (res_grant == GRANT_LATER) || (res_reply == REPLY_COMP)
                          || (res_reply == REPLY_WRITE);
        if (res_grant == GRANT_LATER) begin
          msg_op_next[t*MOP_W+:MOP_W] = `CVH_MRSP_GRANT;
        end else if (res_reply == REPLY_WRITE) begin
          msg_op_next[t*MOP_W+:MOP_W] = `CVH_MRSP_WDATA_GO;
        end else begin
          msg_op_next[t*MOP_W+:MOP_W] = `CVH_MRSP_COMP;
        end
      end else if (msg_req_reg[t]) begin
        if (msg_sent_valid && (msg_sent_trk == index)) begin
          msg_req_next[t] = 1'b0;
        end
      end else if (upg_wait_reg[t] && all_rsp[t]) begin
        upg_wait_next[t]            = 1'b0;
        msg_req_next[t]             = 1'b1;
        msg_op_next[t*MOP_W+:MOP_W] = `CVH_MRSP_COMP_UPG;
      end else if (comp_wait_reg[t] && wdata_seen_reg[t]) begin
        comp_wait_next[t]           = 1'b0;
        msg_req_next[t]             = 1'b1;
        msg_op_next[t*MOP_W+:MOP_W] = `CVH_MRSP_COMP;
      end

      // Fast Grant still in the m_rsp register
      if (res_hit) begin
        fast_wait_next[t] = (res_grant == GRANT_NOW) && !(fg_sent_valid && (fg_sent_trk == index));
      end else if (fg_sent_valid && (fg_sent_trk == index)) begin
        fast_wait_next[t] = 1'b0;
      end

      // CompAck, only once a completion naming the entry has gone out:
      // CompUpgrade, or CompData from the core of a forwarding snoop. An
      // answer that forwarded nothing sends the CompAck to the line buffer.
      if (res_hit) begin
        ack_wait_next[t] = res_need_ack;
      end else if (ack_hit && comp_out_reg[t]) begin
        ack_wait_next[t] = 1'b0;
      end
      if (msg_sent_valid && (msg_sent_trk == index)
          && (msg_op_reg[t*MOP_W+:MOP_W] == `CVH_MRSP_COMP_UPG)) begin
        comp_out_next[t] = 1'b1;
      end
      if (snp_sent_valid && (snp_sent_trk == index)
          && ((snp_op_reg[t*SOP_W+:SOP_W] == `CVH_SNP_SHARED_FWD)
              || (snp_op_reg[t*SOP_W+:SOP_W] == `CVH_SNP_UNIQUE_FWD))) begin
        comp_out_next[t] = 1'b1;
      end

      // Clear on allocation and release
      if ((alloc_valid && (alloc_trk == index)) || (rel_valid && (rel_trk == index))) begin
        resolved_next[t]             = 1'b0;
        snp_req_next[t]              = 1'b0;
        fwd_pend_next[t]             = 1'b0;
        fwd_seen_next[t]             = 1'b0;
        rd_wait_next[t]              = 1'b0;
        rd_req_next[t]               = 1'b0;
        rd_busy_next[t]              = 1'b0;
        lb_next[t]                   = 1'b0;
        msg_req_next[t]              = 1'b0;
        upg_wait_next[t]             = 1'b0;
        comp_wait_next[t]            = 1'b0;
        wdata_seen_next[t]           = 1'b0;
        ack_wait_next[t]             = 1'b0;
        comp_out_next[t]             = 1'b0;
        fast_wait_next[t]            = 1'b0;
      end
    end
  end

  // ==========================================================================
  // Refused answers and CompAcks
  // ==========================================================================

  always @* begin : p_refused
    integer k;
    for (k = 0; k < SLOTS; k = k + 1) begin
      rsp_refused[k] = rsp_valid[k] && (rsp_twice[k] || !(|rsp_owed[k*TRACKERS+:TRACKERS]));
      ack_refused[k] = ack_valid[k] && (ack_twice[k] || !ack_wait_reg[rsp_trk[k*TRK_W+:TRK_W]]
                                        || !comp_out_reg[rsp_trk[k*TRK_W+:TRK_W]]);
    end
    drsp_refused = drsp_valid && !(|drsp_owed);
  end

  assign dfirst_taken = (|dfirst_owed) && !dfirst_twice;

  // The next first beat reaches this intake no earlier than the drsp pulse
  // of the message before it, so one verdict is held at a time
  always @(posedge clk) begin
    if (!rst_n) begin
      dheld_valid_reg <= 1'b0;
      dveto_reg       <= 1'b0;
    end else if (dfirst_valid) begin
      dheld_valid_reg <= dfirst_taken;
      dveto_reg       <= !dfirst_taken;
    end else if (drsp_valid) begin
      dheld_valid_reg <= 1'b0;
      dveto_reg       <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (dfirst_valid) begin
      dheld_trk_reg <= dfirst_trk;
      dheld_src_reg <= dfirst_src;
    end
  end

  // ==========================================================================
  // Registers
  // ==========================================================================

  always @(posedge clk) begin
    if (!rst_n) begin
      resolved_reg   <= {TRACKERS{1'b0}};
      snp_req_reg    <= {TRACKERS{1'b0}};
      fwd_pend_reg   <= {TRACKERS{1'b0}};
      fwd_seen_reg   <= {TRACKERS{1'b0}};
      rd_wait_reg    <= {TRACKERS{1'b0}};
      rd_req_reg     <= {TRACKERS{1'b0}};
      rd_busy_reg    <= {TRACKERS{1'b0}};
      lb_reg         <= {TRACKERS{1'b0}};
      msg_req_reg    <= {TRACKERS{1'b0}};
      upg_wait_reg   <= {TRACKERS{1'b0}};
      comp_wait_reg  <= {TRACKERS{1'b0}};
      wdata_seen_reg <= {TRACKERS{1'b0}};
      ack_wait_reg   <= {TRACKERS{1'b0}};
      comp_out_reg   <= {TRACKERS{1'b0}};
      fast_wait_reg  <= {TRACKERS{1'b0}};
    end else begin
      resolved_reg   <= resolved_next;
      snp_req_reg    <= snp_req_next;
      fwd_pend_reg   <= fwd_pend_next;
      fwd_seen_reg   <= fwd_seen_next;
      rd_wait_reg    <= rd_wait_next;
      rd_req_reg     <= rd_req_next;
      rd_busy_reg    <= rd_busy_next;
      lb_reg         <= lb_next;
      msg_req_reg    <= msg_req_next;
      upg_wait_reg   <= upg_wait_next;
      comp_wait_reg  <= comp_wait_next;
      wdata_seen_reg <= wdata_seen_next;
      ack_wait_reg   <= ack_wait_next;
      comp_out_reg   <= comp_out_next;
      fast_wait_reg  <= fast_wait_next;
    end
  end

  // Fields that are read only while their flag is set
  always @(posedge clk) begin
    snp_op_reg   <= snp_op_next;
    targets_reg  <= targets_next;
    fwd_core_reg <= fwd_core_next;
    msg_op_reg   <= msg_op_next;
    gstate_reg   <= gstate_next;
    dirty_reg    <= dirty_next;
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================

  assign trk_gstate = gstate_reg;
  assign trk_dirty = dirty_reg;
  assign trk_snp_req = snp_req_reg;
  assign trk_snp_op = snp_op_reg;
  assign trk_snp_targets = targets_reg;
  assign trk_rd_req = rd_req_reg;
  assign trk_msg_req = msg_req_reg;
  assign trk_msg_op = msg_op_reg;

  // What each entry waits for: lookup, snoop responses, memory read, data to
  // send, write data, CompAck
  reg [TRACKERS*6-1:0] wait_image;
  integer f;
  always @* begin
    for (f = 0; f < TRACKERS; f = f + 1) begin
      wait_image[f*6+:6] = {
        ack_wait_reg[f],
        comp_wait_reg[f],
        home_hold[f],
        rd_wait_reg[f] || rd_req_reg[f] || rd_busy_reg[f],
        resolved_reg[f] && !all_rsp[f],
        !resolved_reg[f]
      };
    end
  end

  assign wait_flags = wait_image;

  // An entry is done when nothing is left to send or to wait for. One whose
  // line buffer is to send the CompData hands off once its read is issued,
  // its Grant has been accepted and every snoop response is in, so the
  // buffer never sends CompData ahead of the Grant.
  wire [TRACKERS-1:0] settled = resolved_reg & all_rsp & ~rd_wait_reg & ~rd_req_reg & ~msg_req_reg
                                & ~upg_wait_reg & ~comp_wait_reg & ~fast_wait_reg & ~home_hold;
  wire [TRACKERS-1:0] sent = settled & ~rd_busy_reg & ~lb_reg;

  assign done     = sent & ~ack_wait_reg;
  assign ack_only = sent & ack_wait_reg;
  assign handoff  = settled & lb_reg;
  assign need_ack = ack_wait_reg;
  assign rsp_done = resolved_reg & all_rsp;

endmodule
