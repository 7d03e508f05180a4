// ============================================================================
// cvh_ingress.v
// Request buffers, credits and tracker allocation
// ============================================================================
`include "cvh_defs.vh"

module cvh_ingress #(
    parameter TRACKERS = 64
) (
    input wire                    clk,
    input wire                    rst_n,
    input wire                    init_done,
    input wire [`CVH_SLICE_W-1:0] slice_id,

    // Request channel
    input  wire                        s_req_valid,
    output wire                        s_req_ready,
    input  wire [   `CVH_REQ_OP_W-1:0] s_req_opcode,
    input  wire [       `CVH_PA_W-1:0] s_req_addr,
    input  wire [     `CVH_CORE_W-1:0] s_req_src,
    input  wire [      `CVH_TXN_W-1:0] s_req_txn,
    input  wire                        s_req_resv,
    input  wire [     `CVH_ATOP_W-1:0] s_req_atop,
    input  wire                        s_req_atsize,
    input  wire [                63:0] s_req_operand,
    input  wire [                63:0] s_req_compare,
    output wire [`CVH_REQ_CLASSES-1:0] s_req_crd,

    // Allocation
    output wire                        alloc_valid,
    output wire [$clog2(TRACKERS)-1:0] alloc_trk,
    output wire [    `CVH_CLASS_W-1:0] alloc_class,
    output wire [   `CVH_REQ_OP_W-1:0] alloc_opcode,
    output wire [       `CVH_LA_W-1:0] alloc_la,
    output wire [     `CVH_CORE_W-1:0] alloc_src,
    output wire [      `CVH_TXN_W-1:0] alloc_txn,
    input  wire [        TRACKERS-1:0] trk_free,
    input  wire                        rel_valid,
    input  wire [$clog2(TRACKERS)-1:0] rel_trk,
    input  wire [    `CVH_CLASS_W-1:0] rel_class,

    // Messages to the egress
    output wire                      ing_msg_valid,
    input  wire                      ing_msg_ready,
    output wire [`CVH_MRSP_OP_W-1:0] ing_msg_op,
    output wire [   `CVH_CORE_W-1:0] ing_msg_tgt,
    output wire [    `CVH_TXN_W-1:0] ing_msg_txn,
    output wire [  `CVH_CLASS_W-1:0] ing_msg_class,

    output wire       err_proto_valid,
    output wire [3:0] err_proto_code,

    // Atomic class head leaves its buffer
    output wire atomic_take,

    // I/O class head from the bridge input buffer
    input  wire                     io_head_valid,
    input  wire [`CVH_REQ_OP_W-1:0] io_head_opcode,
    input  wire [    `CVH_LA_W-1:0] io_head_la,
    input  wire [`CVH_IO_TAG_W-1:0] io_head_tag,
    output wire                     io_head_take,

    // Full-set retry
    output wire                   alloc_resv,
    input  wire                   rel_retry,
    input  wire [`CVH_CORE_W-1:0] rel_src,
    input  wire [ `CVH_TXN_W-1:0] rel_txn,
    output wire                   rty_room
);

  localparam CLASSES = `CVH_REQ_CLASSES;
  localparam OP_W = `CVH_REQ_OP_W;
  localparam LA_W = `CVH_LA_W;
  localparam CORE_W = `CVH_CORE_W;
  localparam TXN_W = `CVH_TXN_W;
  localparam CLASS_W = `CVH_CLASS_W;
  localparam TRK_W = $clog2(TRACKERS);
  localparam MOP_W = `CVH_MRSP_OP_W;
  localparam CORES = `CVH_CORES;
  localparam PICK_W = (TRACKERS > 1) ? $clog2(TRACKERS) : 1;
  localparam CNT_W = TRK_W + 1;

  localparam ENTRY_W = 2 + OP_W + LA_W + CORE_W + TXN_W;
  localparam MSG_W = MOP_W + CORE_W + TXN_W + CLASS_W;
  localparam CRD_W = $clog2(`CVH_CRD_READ + 1);

  // Buffered request fields
  localparam E_TXN = 0;
  localparam E_SRC = E_TXN + TXN_W;
  localparam E_LA = E_SRC + CORE_W;
  localparam E_OP = E_LA + LA_W;
  localparam E_RESV = E_OP + OP_W;
  localparam E_BAD = E_RESV + 1;

  // Tracker minimums, none for the read class
  localparam [CNT_W-1:0] MIN_WREVICT = `CVH_TRK_MIN_WREVICT;
  localparam [CNT_W-1:0] MIN_ATOMIC = `CVH_TRK_MIN_ATOMIC;
  localparam [CNT_W-1:0] MIN_IO = `CVH_TRK_MIN_IO;

  // Atomic operands travel beside the class buffer, outside this unit
  wire unused_ok = &{1'b0, s_req_operand, s_req_compare, s_req_addr[5:3], rel_trk};

  // ==========================================================================
  // Functions
  // ==========================================================================

  function [CLASS_W-1:0] class_of;
    input [OP_W-1:0] opcode;
    begin
      case (opcode)
        `CVH_REQ_WRITE_BACK, `CVH_REQ_EVICT: class_of = `CVH_CLASS_WREVICT;
        `CVH_REQ_ATOMIC:                     class_of = `CVH_CLASS_ATOMIC;
        default:                             class_of = `CVH_CLASS_READ;
      endcase
    end
  endfunction

  function known_op;
    input [OP_W-1:0] opcode;
    begin
      case (opcode)
        `CVH_REQ_READ_SHARED, `CVH_REQ_READ_UNIQUE, `CVH_REQ_MAKE_UNIQUE,
        `CVH_REQ_WRITE_BACK, `CVH_REQ_EVICT, `CVH_REQ_ATOMIC:
        known_op = 1'b1;
        default: known_op = 1'b0;
      endcase
    end
  endfunction

  function [`CVH_SLICE_W-1:0] slice_of;
    input [LA_W-1:0] la;
    integer i;
    begin
      slice_of = la[`CVH_SLICE_W-1:0];
      for (i = 0; i < 13; i = i + 1) begin
        slice_of = slice_of ^ la[3*i+3+:3];
      end
    end
  endfunction

  function integer depth_of;
    input [CLASS_W-1:0] class_idx;
    begin
      case (class_idx)
        `CVH_CLASS_READ:    depth_of = `CVH_CRD_READ;
        `CVH_CLASS_WREVICT: depth_of = `CVH_CRD_WREVICT;
        default:            depth_of = `CVH_CRD_ATOMIC;
      endcase
    end
  endfunction

  // ==========================================================================
  // Acceptance register
  // ==========================================================================

  reg                ready_reg;
  reg                acc_valid_reg;
  reg  [CLASS_W-1:0] acc_class_reg;
  reg  [ENTRY_W-1:0] acc_entry_reg;
  reg                err_proto_reg;
  reg  [        3:0] err_proto_code_reg;

  wire               req_take = s_req_valid && ready_reg;
  wire [   LA_W-1:0] req_la = s_req_addr[`CVH_PA_W-1:`CVH_LINE_OFS_W];
  wire               req_known = known_op(s_req_opcode);
  wire               req_misrouted = slice_of(req_la) != slice_id;
  // Atomic with an unknown operation or an offset that is not a multiple of its size
  wire               req_atomic = (s_req_opcode == `CVH_REQ_ATOMIC);
  wire [        2:0] req_ofs_low = s_req_addr[2:0] & {s_req_atsize, 2'b11};
  wire               req_atomic_bad = req_atomic
                                      && ((s_req_atop == 3'd7) || (req_ofs_low != 3'd0));
  wire               req_bad = req_misrouted || !req_known || req_atomic_bad;

  always @(posedge clk) begin
    if (!rst_n) begin
      ready_reg     <= 1'b0;
      acc_valid_reg <= 1'b0;
      err_proto_reg <= 1'b0;
    end else begin
      ready_reg     <= init_done;
      acc_valid_reg <= req_take;
      err_proto_reg <= req_take && req_bad;
    end
  end

  // Code of the error record, misrouting first
  always @(posedge clk) begin
    err_proto_code_reg <= req_misrouted ? 4'd0 : !req_known ? 4'd1 : 4'd2;
  end

  always @(posedge clk) begin
    if (req_take) begin
      acc_class_reg <= class_of(s_req_opcode);
      acc_entry_reg <= {req_bad, s_req_resv, s_req_opcode, req_la, s_req_src, s_req_txn};
    end
  end

  assign s_req_ready     = ready_reg;
  assign err_proto_valid = err_proto_reg;
  assign err_proto_code  = err_proto_code_reg;

  // ==========================================================================
  // Class buffers
  // ==========================================================================

  wire [  CLASSES*CRD_W-1:0] buf_depth;
  wire [        CLASSES-1:0] buf_empty;
  wire [CLASSES*ENTRY_W-1:0] buf_head;
  wire [        CLASSES-1:0] buf_push;
  wire [        CLASSES-1:0] buf_pop;
  wire [        CLASSES-1:0] head_take;
  wire [        CLASSES-1:0] head_valid;
  wire [CLASSES*ENTRY_W-1:0] head_entry;

  genvar k;
  generate
    for (k = 0; k < CLASSES; k = k + 1) begin : g_buf
      localparam integer DEPTH = depth_of(k);

      assign buf_depth[k*CRD_W+:CRD_W] = DEPTH[CRD_W-1:0];

      wire acc_hit = acc_valid_reg && (acc_class_reg == k);

      // An idle class passes the acceptance register straight to allocation
      assign buf_push[k] = acc_hit && !(buf_empty[k] && head_take[k]);
      assign buf_pop[k]  = !buf_empty[k] && head_take[k];

      /* verilator lint_off PINCONNECTEMPTY */
      cvh_fifo #(
          .WIDTH(ENTRY_W),
          .DEPTH(DEPTH)
      ) u_buf (
          .clk      (clk),
          .rst_n    (rst_n),
          .push     (buf_push[k]),
          .push_data(acc_entry_reg),
          .full     (),
          .pop      (buf_pop[k]),
          .pop_data (buf_head[k*ENTRY_W+:ENTRY_W]),
          .empty    (buf_empty[k]),
          .count    ()
      );
      /* verilator lint_on PINCONNECTEMPTY */

      assign head_valid[k] = !buf_empty[k] || acc_hit;
      assign head_entry[k*ENTRY_W+:ENTRY_W] = buf_empty[k] ? acc_entry_reg
                                                           : buf_head[k*ENTRY_W+:ENTRY_W];
    end
  endgenerate

  // ==========================================================================
  // Tracker accounting
  // ==========================================================================

  // The I/O class is never retried. Its head waits for a tracker, and its own
  // minimum keeps two free for it while it holds fewer.
  reg  [CNT_W-1:0] io_held_reg;
  wire [CNT_W-1:0] io_unmet = (io_held_reg < MIN_IO) ? MIN_IO - io_held_reg : {CNT_W{1'b0}};

  // Trackers held per class count both allocated and reserved entries. The
  // spare count is the free trackers that nobody holds a reservation for.
  reg [  CNT_W-1:0] held_reg     [0:CLASSES-1];
  reg [  CNT_W-1:0] spare_reg;
  reg [  CNT_W-1:0] unmet        [0:CLASSES-1];
  reg [CLASSES-1:0] may_take;
  reg [    CNT_W:0] others_unmet;

  always @* begin : p_class_room
    integer c, d;
    for (c = 0; c < CLASSES; c = c + 1) begin
      unmet[c] = {CNT_W{1'b0}};
    end
    if (held_reg[`CVH_CLASS_WREVICT] < MIN_WREVICT) begin
      unmet[`CVH_CLASS_WREVICT] = MIN_WREVICT - held_reg[`CVH_CLASS_WREVICT];
    end
    if (held_reg[`CVH_CLASS_ATOMIC] < MIN_ATOMIC) begin
      unmet[`CVH_CLASS_ATOMIC] = MIN_ATOMIC - held_reg[`CVH_CLASS_ATOMIC];
    end

    for (c = 0; c < CLASSES; c = c + 1) begin
      others_unmet = {1'b0, io_unmet};
      for (d = 0; d < CLASSES; d = d + 1) begin
        if (d != c) begin
          others_unmet = others_unmet + {1'b0, unmet[d]};
        end
      end
      may_take[c] = {1'b0, spare_reg} > others_unmet;
    end
  end

  // ==========================================================================
  // Retried trackers
  // ==========================================================================

  // A tracker whose allocating miss found its set full without a reservation
  // is released with rel_retry. Its RetryAck waits here for a cycle in which
  // the message queue takes nothing else, and the tracker holds further
  // retries back while this queue has no room.
  localparam RTY_DEPTH = 4;
  localparam RTY_W = CORE_W + TXN_W + CLASS_W;
  localparam RTY_CNT_W = $clog2(RTY_DEPTH + 1);

  wire                 rty_push = rel_valid && rel_retry;
  wire                 rty_empty;
  wire [    RTY_W-1:0] rty_head;
  wire [RTY_CNT_W-1:0] rty_count;
  wire                 rty_pop;
  wire [  CLASSES-1:0] rty_event;

  cvh_fifo #(
      .WIDTH(RTY_W),
      .DEPTH(RTY_DEPTH)
  ) u_rty (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (rty_push),
      .push_data({rel_src, rel_txn, rel_class}),
      /* verilator lint_off PINCONNECTEMPTY */
      .full     (),
      /* verilator lint_on PINCONNECTEMPTY */
      .pop      (rty_pop),
      .pop_data (rty_head),
      .empty    (rty_empty),
      .count    (rty_count)
  );

  assign rty_room  = ({1'b0, rty_count} + {{RTY_CNT_W{1'b0}}, rty_push}) < RTY_DEPTH;
  assign rty_event = {CLASSES{rty_pop}} & ({{(CLASSES - 1) {1'b0}}, 1'b1} << rty_head[0+:CLASS_W]);

  // ==========================================================================
  // Reservations and retried requesters
  // ==========================================================================

  wire [       CLASSES-1:0] waiting;
  wire [CLASSES*CORE_W-1:0] waiting_head;
  wire [ CLASSES*CORES-1:0] resv_held;
  wire [       CLASSES-1:0] retry_event;
  wire [       CLASSES-1:0] use_event;
  wire [       CLASSES-1:0] grant_event;
  wire [CLASSES*CORE_W-1:0] head_src;
  wire [       CLASSES-1:0] head_held;

  generate
    for (k = 0; k < CLASSES; k = k + 1) begin : g_retry
      wire [CORES-1:0] class_held = resv_held[k*CORES+:CORES];

      assign head_src[k*CORE_W+:CORE_W] = head_entry[k*ENTRY_W+E_SRC+:CORE_W];
      assign head_held[k]               = class_held[head_src[k*CORE_W+:CORE_W]];

      cvh_ingress_retry #(
          .CORES(CORES)
      ) u_retry (
          .clk        (clk),
          .rst_n      (rst_n),
          .retry_valid(retry_event[k] || rty_event[k]),
          .retry_core (rty_event[k] ? rty_head[CLASS_W+TXN_W+:CORE_W] : head_src[k*CORE_W+:CORE_W]),
          .grant_valid(grant_event[k]),
          .use_valid  (use_event[k]),
          .use_core   (head_src[k*CORE_W+:CORE_W]),
          .waiting    (waiting[k]),
          .head_core  (waiting_head[k*CORE_W+:CORE_W]),
          .resv_held  (resv_held[k*CORES+:CORES])
      );
    end
  endgenerate

  // ==========================================================================
  // PCrdGrant
  // ==========================================================================

  // A waiting class may be granted whenever a spare tracker would also pass
  // its allocation check. New requests of that class are retried meanwhile,
  // so a freed tracker goes to the oldest waiter ahead of a newcomer.
  wire               msg_full;
  wire [CLASSES-1:0] grant_req = (waiting & may_take) & {CLASSES{!msg_full}};
  wire               grant_now;
  wire [CLASSES-1:0] grant_sel;
  wire [        1:0] grant_idx;

  cvh_rr_arb #(
      .N(CLASSES)
  ) u_grant_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (grant_req),
      .advance    (grant_now),
      .grant_valid(grant_now),
      .grant      (grant_sel),
      .grant_idx  (grant_idx)
  );

  assign grant_event = grant_sel & {CLASSES{grant_now}};

  // ==========================================================================
  // Allocation decision
  // ==========================================================================

  reg                 alloc_valid_reg;
  reg  [   TRK_W-1:0] alloc_trk_reg;
  reg  [ CLASS_W-1:0] alloc_class_reg;
  reg  [  E_RESV-1:0] alloc_entry_reg;
  reg  [TRACKERS-1:0] inflight_reg;
  wire                pick_valid;
  wire [TRACKERS-1:0] pick_grant;
  wire [  PICK_W-1:0] pick_idx;
  wire                alloc_now;

  // Free tracker pick, skipping the entry already in the allocation register.
  // That entry is held one-hot beside alloc_trk_reg, because decoding the
  // register in front of the pick made the longest path of the slice.
  cvh_rr_arb #(
      .N(TRACKERS)
  ) u_pick_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (trk_free & ~inflight_reg),
      .advance    (alloc_now),
      .grant_valid(pick_valid),
      .grant      (pick_grant),
      .grant_idx  (pick_idx)
  );

  reg [CLASSES-1:0] use_resv;
  reg [CLASSES-1:0] alloc_ok;
  reg [CLASSES-1:0] can_take;

  // Retried requests still waiting for a PCrdGrant, over all classes. A new
  // request may pass a waiting class only while the spare trackers outnumber
  // them, so it never takes a tracker that a waiter needs. Without this a
  // short burst that fills the trackers leaves the slice retrying every new
  // request until the message queue has drained every waiter.
  localparam WAIT_W = 14;

  reg  [WAIT_W-1:0] waiting_total_reg;
  wire              waiters_covered = {{(WAIT_W - CNT_W) {1'b0}}, spare_reg} > waiting_total_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      waiting_total_reg <= {WAIT_W{1'b0}};
    end else begin
      waiting_total_reg <= waiting_total_reg + {{(WAIT_W - 1) {1'b0}}, |retry_event || rty_pop}
                                             - {{(WAIT_W - 1) {1'b0}}, grant_now};
    end
  end

  // A class head that finds no tracker waits up to HOLD_CYCLES for one before
  // it is retried. Trackers of hits free every few cycles, and a retry costs
  // two m_rsp messages, which under load turns a short burst into a lasting
  // retry storm. A misrouted or unknown request is answered at once.
  localparam HOLD_CYCLES = 16;
  localparam HOLD_W = $clog2(HOLD_CYCLES + 1);

  reg  [       HOLD_W-1:0] hold_reg       [0:CLASSES-1];
  reg  [      CLASSES-1:0] hold_done;

  always @* begin : p_class_pick
    integer c;
    for (c = 0; c < CLASSES; c = c + 1) begin
      use_resv[c]  = head_entry[c*ENTRY_W+E_RESV] && !head_entry[c*ENTRY_W+E_BAD] && head_held[c];
      alloc_ok[c]  = pick_valid && !head_entry[c*ENTRY_W+E_BAD]
                     && (use_resv[c] || (may_take[c] && (!waiting[c] || waiters_covered) && !grant_now));
      hold_done[c] = (hold_reg[c] == HOLD_CYCLES[HOLD_W-1:0]) || head_entry[c*ENTRY_W+E_BAD];
      can_take[c]  = head_valid[c] && (alloc_ok[c] || (hold_done[c] && !msg_full && !grant_now));
    end
  end

  always @(posedge clk) begin : p_class_hold
    integer c;
    for (c = 0; c < CLASSES; c = c + 1) begin
      if (!rst_n || head_take[c] || !head_valid[c]) begin
        hold_reg[c] <= {HOLD_W{1'b0}};
      end else if (!hold_done[c]) begin
        hold_reg[c] <= hold_reg[c] + {{(HOLD_W - 1) {1'b0}}, 1'b1};
      end
    end
  end

  // I/O head
  reg  [  CNT_W:0] io_others_unmet;

  always @* begin : p_io_room
    integer c;
    io_others_unmet = {(CNT_W + 1) {1'b0}};
    for (c = 0; c < CLASSES; c = c + 1) begin
      io_others_unmet = io_others_unmet + {1'b0, unmet[c]};
    end
  end

  wire               io_can_take = io_head_valid && pick_valid && !grant_now
                                   && ({1'b0, spare_reg} > io_others_unmet);
  wire [ENTRY_W-1:0] io_entry = {
    1'b0, 1'b0, io_head_opcode, io_head_la, {CORE_W{1'b0}},
    {{(TXN_W - `CVH_IO_TAG_W) {1'b0}}, io_head_tag}
  };

  wire               take_now;
  wire [  CLASSES:0] take_sel;
  wire [        1:0] take_idx;

  // The I/O head joins the round-robin as a fourth class
  cvh_rr_arb #(
      .N(CLASSES + 1)
  ) u_class_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        ({io_can_take, can_take}),
      .advance    (take_now),
      .grant_valid(take_now),
      .grant      (take_sel),
      .grant_idx  (take_idx)
  );

  wire                   take_io = take_sel[CLASSES];
  wire [(CLASSES+1)*ENTRY_W-1:0] all_entry = {io_entry, head_entry};
  wire [    CLASSES:0]   all_alloc_ok = {io_can_take, alloc_ok};
  wire [    CLASSES:0]   all_use_resv = {1'b0, use_resv};
  wire [ENTRY_W-1:0] take_entry = all_entry[take_idx*ENTRY_W+:ENTRY_W];
  wire               take_alloc = take_now && all_alloc_ok[take_idx];
  wire               take_bad = take_entry[E_BAD];
  wire               take_retry = take_now && !take_alloc && !take_bad;
  wire               take_comp = take_now && !take_alloc && take_bad;
  wire               take_normal = take_alloc && !all_use_resv[take_idx];

  assign rty_pop     = !rty_empty && !msg_full && !grant_now && !take_retry && !take_comp;

  assign head_take   = take_sel[CLASSES-1:0] & {CLASSES{take_now}};
  assign alloc_now   = take_alloc;
  assign retry_event = take_sel[CLASSES-1:0] & {CLASSES{take_retry}};
  assign use_event   = take_sel[CLASSES-1:0] & {CLASSES{take_alloc}} & use_resv;

  always @(posedge clk) begin
    if (!rst_n) begin
      alloc_valid_reg <= 1'b0;
      inflight_reg    <= {TRACKERS{1'b0}};
    end else begin
      alloc_valid_reg <= take_alloc;
      inflight_reg    <= take_alloc ? pick_grant : {TRACKERS{1'b0}};
    end
  end

  always @(posedge clk) begin
    if (take_alloc) begin
      alloc_trk_reg   <= pick_idx;
      alloc_class_reg <= take_idx;
      alloc_entry_reg <= take_entry[E_RESV-1:0];
    end
  end

  reg alloc_resv_reg;

  always @(posedge clk) begin
    if (take_alloc) begin
      alloc_resv_reg <= all_use_resv[take_idx];
    end
  end

  assign alloc_resv   = alloc_resv_reg;
  assign alloc_valid  = alloc_valid_reg;
  assign alloc_trk    = alloc_trk_reg;
  assign alloc_class  = alloc_class_reg;
  assign alloc_opcode = alloc_entry_reg[E_OP+:OP_W];
  assign alloc_la     = alloc_entry_reg[E_LA+:LA_W];
  assign alloc_src    = alloc_entry_reg[E_SRC+:CORE_W];
  assign alloc_txn    = alloc_entry_reg[E_TXN+:TXN_W];

  // Counts
  always @(posedge clk) begin : p_class_count
    integer c;
    if (!rst_n) begin
      spare_reg <= TRACKERS[CNT_W-1:0];
      for (c = 0; c < CLASSES; c = c + 1) begin
        held_reg[c] <= {CNT_W{1'b0}};
      end
    end else begin
      spare_reg <= spare_reg - {{(CNT_W - 1) {1'b0}}, take_normal}
                             - {{(CNT_W - 1) {1'b0}}, grant_now}
                             + {{(CNT_W - 1) {1'b0}}, rel_valid};
      for (c = 0; c < CLASSES; c = c + 1) begin
        held_reg[c] <= held_reg[c]
            + {{(CNT_W - 1) {1'b0}}, take_normal && (take_idx == c[CLASS_W-1:0])}
            + {{(CNT_W - 1) {1'b0}}, grant_now && (grant_idx == c[CLASS_W-1:0])}
            - {{(CNT_W - 1) {1'b0}}, rel_valid && (rel_class == c[CLASS_W-1:0])};
      end
    end
  end

  // ==========================================================================
  // I/O class
  // ==========================================================================

  always @(posedge clk) begin
    if (!rst_n) begin
      io_held_reg <= {CNT_W{1'b0}};
    end else begin
      io_held_reg <= io_held_reg + {{(CNT_W - 1) {1'b0}}, take_alloc && take_io}
                                 - {{(CNT_W - 1) {1'b0}}, rel_valid && (rel_class == `CVH_CLASS_IO)};
    end
  end

  assign io_head_take = take_now && take_io;
  assign atomic_take  = head_take[`CVH_CLASS_ATOMIC];

  // ==========================================================================
  // Credit return
  // ==========================================================================

  // The owed counts start at the buffer depths, so the initial credits go
  // out through the same path as the returned ones once init_done is seen.
  reg [  CRD_W-1:0] crd_owed_reg[0:CLASSES-1];
  reg [CLASSES-1:0] crd_reg;
  reg [CLASSES-1:0] crd_pulse;

  always @* begin : p_class_resv
    integer c;
    for (c = 0; c < CLASSES; c = c + 1) begin
      crd_pulse[c] = ready_reg && (crd_owed_reg[c] != {CRD_W{1'b0}});
    end
  end

  always @(posedge clk) begin : p_class_resv_reg
    integer c;
    if (!rst_n) begin
      crd_reg <= {CLASSES{1'b0}};
      for (c = 0; c < CLASSES; c = c + 1) begin
        crd_owed_reg[c] <= buf_depth[c*CRD_W+:CRD_W];
      end
    end else begin
      crd_reg <= crd_pulse;
      for (c = 0; c < CLASSES; c = c + 1) begin
        crd_owed_reg[c] <= crd_owed_reg[c] + {{(CRD_W - 1) {1'b0}}, head_take[c]}
                                           - {{(CRD_W - 1) {1'b0}}, crd_pulse[c]};
      end
    end
  end

  assign s_req_crd = crd_reg;

  // ==========================================================================
  // Messages
  // ==========================================================================

  // RetryAck, Comp and PCrdGrant share one queue, so a PCrdGrant never
  // overtakes the RetryAck it answers. A grant takes the slot first.
  wire             msg_empty;
  wire [MSG_W-1:0] msg_head;
  reg  [MSG_W-1:0] msg_push_data;

  always @* begin
    if (grant_now) begin
      msg_push_data = {
        `CVH_MRSP_PCRD_GRANT, waiting_head[grant_idx*CORE_W+:CORE_W], {TXN_W{1'b0}}, grant_idx
      };
    end else if (take_retry) begin
      msg_push_data = {
        `CVH_MRSP_RETRY_ACK, take_entry[E_SRC+:CORE_W], take_entry[E_TXN+:TXN_W], take_idx
      };
    end else if (rty_pop) begin
      msg_push_data = {`CVH_MRSP_RETRY_ACK, rty_head};
    end else begin
      msg_push_data = {
        `CVH_MRSP_COMP, take_entry[E_SRC+:CORE_W], take_entry[E_TXN+:TXN_W], {CLASS_W{1'b0}}
      };
    end
  end

  /* verilator lint_off PINCONNECTEMPTY */
  cvh_fifo #(
      .WIDTH(MSG_W),
      .DEPTH(4)
  ) u_msg (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (grant_now || take_retry || take_comp || rty_pop),
      .push_data(msg_push_data),
      .full     (msg_full),
      .pop      (ing_msg_valid && ing_msg_ready),
      .pop_data (msg_head),
      .empty    (msg_empty),
      .count    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign ing_msg_valid = !msg_empty;
  assign ing_msg_op    = msg_head[MSG_W-1-:MOP_W];
  assign ing_msg_tgt   = msg_head[CLASS_W+TXN_W+:CORE_W];
  assign ing_msg_txn   = msg_head[CLASS_W+:TXN_W];
  assign ing_msg_class = msg_head[0+:CLASS_W];

endmodule
