// ============================================================================
// cvh_ingress_chk.sv
// Assertions for request intake and tracker accounting
// ============================================================================
`include "cvh_defs.vh"

module cvh_ingress_chk #(
    parameter TRACKERS = 64
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        s_req_valid,
    input logic                        s_req_ready,
    input logic [   `CVH_REQ_OP_W-1:0] s_req_opcode,
    input logic [`CVH_REQ_CLASSES-1:0] s_req_crd,
    input logic                        alloc_valid,
    input logic [$clog2(TRACKERS)-1:0] alloc_trk,
    input logic [        TRACKERS-1:0] trk_free,
    input logic                        ing_msg_valid,
    input logic                        ing_msg_ready,
    input logic [  `CVH_MRSP_OP_W-1:0] ing_msg_op,
    input logic [     `CVH_CORE_W-1:0] ing_msg_tgt,
    input logic [      `CVH_TXN_W-1:0] ing_msg_txn,
    input logic [    `CVH_CLASS_W-1:0] ing_msg_class,
    input logic [        TRACKERS-1:0] inflight,
    input logic [  $clog2(TRACKERS):0] spare_reg,
    input logic [  $clog2(TRACKERS):0] held_wrevict,
    input logic [  $clog2(TRACKERS):0] held_atomic,
    input logic [  $clog2(TRACKERS):0] io_unmet,
    input logic                        grant_now,
    input logic [`CVH_REQ_CLASSES-1:0] use_event
);

  localparam TRK_W = $clog2(TRACKERS);
  localparam CLASSES = `CVH_REQ_CLASSES;
  localparam CNT_W = TRK_W + 1;

  // ==========================================================================
  // Credits
  // ==========================================================================

  // Unknown opcodes are charged to the read class, as in the ingress
  logic [CLASSES-1:0] req_class_hit;
  always_comb begin
    req_class_hit = '0;
    case (s_req_opcode)
      `CVH_REQ_WRITE_BACK, `CVH_REQ_EVICT: req_class_hit[`CVH_CLASS_WREVICT] = 1'b1;
      `CVH_REQ_ATOMIC:                     req_class_hit[`CVH_CLASS_ATOMIC] = 1'b1;
      default:                             req_class_hit[`CVH_CLASS_READ] = 1'b1;
    endcase
  end

  logic [4:0] credits                               [CLASSES];
  wire        req_take = s_req_valid && s_req_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int c = 0; c < CLASSES; c++) credits[c] <= '0;
    end else begin
      for (int c = 0; c < CLASSES; c++) begin
        credits[c] <= credits[c] + 5'(s_req_crd[c]) - 5'(req_take && req_class_hit[c]);
      end
    end
  end

  a_crd_after_init :
  assert property (@(posedge clk) disable iff (!rst_n) s_req_crd != '0 |-> s_req_ready)
  else $error("credit returned before initialization ended");

  a_crd_read_bound :
  assert property (@(posedge clk) disable iff (!rst_n) credits[`CVH_CLASS_READ] <= `CVH_CRD_READ)
  else $error("more read credits returned than the buffer holds");

  a_crd_wrevict_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
                   credits[`CVH_CLASS_WREVICT] <= `CVH_CRD_WREVICT)
  else $error("more write-evict credits returned than the buffer holds");

  a_crd_atomic_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
                   credits[`CVH_CLASS_ATOMIC] <= `CVH_CRD_ATOMIC)
  else $error("more atomic credits returned than the buffer holds");

  // Input assumption: a request spends a credit it holds
  a_req_credited :
  assert property (@(posedge clk) disable iff (!rst_n)
                   req_take |-> (credits[0] != '0 || !req_class_hit[0])
                   && (credits[1] != '0 || !req_class_hit[1])
                   && (credits[2] != '0 || !req_class_hit[2]))
  else $error("request without a credit");

  // ==========================================================================
  // Tracker accounting
  // ==========================================================================

  logic [CNT_W:0] unmet_sum;
  always_comb begin
    unmet_sum = (CNT_W + 1)'(io_unmet);
    if (held_wrevict < CNT_W'(`CVH_TRK_MIN_WREVICT)) begin
      unmet_sum = unmet_sum + (CNT_W + 1)'(CNT_W'(`CVH_TRK_MIN_WREVICT) - held_wrevict);
    end
    if (held_atomic < CNT_W'(`CVH_TRK_MIN_ATOMIC)) begin
      unmet_sum = unmet_sum + (CNT_W + 1)'(CNT_W'(`CVH_TRK_MIN_ATOMIC) - held_atomic);
    end
  end

  a_minimums_kept :
  assert property (@(posedge clk) disable iff (!rst_n) {1'b0, spare_reg} >= unmet_sum)
  else $error("spare trackers no longer cover the unmet class minimums");

  // Reservations made minus reservations used
  logic [CNT_W-1:0] reserved;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reserved <= '0;
    end else begin
      reserved <= reserved + CNT_W'(grant_now) - CNT_W'($countones(use_event));
    end
  end

  a_free_accounted :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(
      trk_free & ~inflight
  ) == spare_reg + reserved)
  else $error("free trackers differ from spare plus reserved");

  a_inflight_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      inflight == (alloc_valid ? (TRACKERS'(1) << alloc_trk) : '0))
  else $error("in-flight mask differs from the allocation register");

  a_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_valid |-> trk_free[alloc_trk])
  else $error("allocation of an entry that is not free");

  // ==========================================================================
  // Messages
  // ==========================================================================

  a_msg_held :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ing_msg_valid && !ing_msg_ready |=> ing_msg_valid
                   && $stable(
      {ing_msg_op, ing_msg_tgt, ing_msg_txn, ing_msg_class}
  ))
  else $error("ingress message changed before it was taken");

endmodule

bind cvh_ingress cvh_ingress_chk #(
    .TRACKERS(TRACKERS)
) u_cvh_ingress_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .s_req_valid  (s_req_valid),
    .s_req_ready  (s_req_ready),
    .s_req_opcode (s_req_opcode),
    .s_req_crd    (s_req_crd),
    .alloc_valid  (alloc_valid),
    .alloc_trk    (alloc_trk),
    .trk_free     (trk_free),
    .ing_msg_valid(ing_msg_valid),
    .ing_msg_ready(ing_msg_ready),
    .ing_msg_op   (ing_msg_op),
    .ing_msg_tgt  (ing_msg_tgt),
    .ing_msg_txn  (ing_msg_txn),
    .ing_msg_class(ing_msg_class),
    .inflight     (inflight_reg),
    .spare_reg    (spare_reg),
    .held_wrevict (held_reg[`CVH_CLASS_WREVICT]),
    .held_atomic  (held_reg[`CVH_CLASS_ATOMIC]),
    .io_unmet     (io_unmet),
    .grant_now    (grant_now),
    .use_event    (use_event)
);
