// ============================================================================
// cvh_egress_chk.sv
// Assertions for the response channel arbiter
// ============================================================================
`include "cvh_defs.vh"

module cvh_egress_chk #(
    parameter TRACKERS = 64,
    parameter VICTIMS  = 64
) (
    input logic                               clk,
    input logic                               rst_n,
    input logic                               fg_valid,
    input logic                               fg_ready,
    input logic [       $clog2(TRACKERS)-1:0] fg_trk,
    input logic [               TRACKERS-1:0] trk_msg_req,
    input logic [TRACKERS*`CVH_MRSP_OP_W-1:0] trk_msg_op,
    input logic                               ing_msg_valid,
    input logic                               ing_msg_ready,
    input logic [         `CVH_MRSP_OP_W-1:0] ing_msg_op,
    input logic [            `CVH_CORE_W-1:0] ing_msg_tgt,
    input logic [             `CVH_TXN_W-1:0] ing_msg_txn,
    input logic [           `CVH_CLASS_W-1:0] ing_msg_class,
    input logic                               vic_free_valid,
    input logic [        $clog2(VICTIMS)-1:0] vic_free_idx,
    input logic                               vic_alloc_valid,
    input logic                               pick_valid_reg,
    input logic [       $clog2(TRACKERS)-1:0] pick_trk_reg,
    input logic                               out_valid_reg,
    input logic                               out_from_trk_reg,
    input logic [       $clog2(TRACKERS)-1:0] out_trk_reg,
    input logic                               m_rsp_valid,
    input logic                               m_rsp_ready,
    input logic [         `CVH_MRSP_OP_W-1:0] m_rsp_opcode,
    input logic [            `CVH_CORE_W-1:0] m_rsp_tgt,
    input logic [             `CVH_TXN_W-1:0] m_rsp_txn,
    input logic [            `CVH_HTID_W-1:0] m_rsp_htid,
    input logic                               m_rsp_dirty,
    input logic [           `CVH_CLASS_W-1:0] m_rsp_class
);

  localparam OP_W = `CVH_MRSP_OP_W;

  logic [OP_W-1:0] pick_op;
  assign pick_op = trk_msg_op[pick_trk_reg*OP_W+:OP_W];

  // ==========================================================================
  // Response channel
  // ==========================================================================

  a_rsp_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n) m_rsp_valid && !m_rsp_ready |=> m_rsp_valid)
  else $error("m_rsp_valid dropped before m_rsp_ready");

  a_rsp_payload_stable :
  assert property (@(posedge clk) disable iff (!rst_n) m_rsp_valid && !m_rsp_ready |=> $stable(
      {m_rsp_opcode, m_rsp_tgt, m_rsp_txn, m_rsp_htid, m_rsp_dirty, m_rsp_class}
  ))
  else $error("m_rsp payload changed before m_rsp_ready");

  a_rsp_opcode_known :
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_rsp_valid |-> m_rsp_opcode <= `CVH_MRSP_PCRD_GRANT)
  else $error("unknown m_rsp opcode");

  // WriteDataGo names a victim entry, every other message a tracker or nothing
  a_rsp_htid_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_rsp_valid |-> (m_rsp_htid[`CVH_HTID_KIND] == `CVH_HTID_VIC)
                                   == (m_rsp_opcode == `CVH_MRSP_WDATA_GO))
  else $error("m_rsp htid kind does not match the opcode");

  a_rsp_dirty_upgrade :
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_rsp_valid && m_rsp_dirty |-> m_rsp_opcode == `CVH_MRSP_COMP_UPG)
  else $error("m_rsp_dirty on a message other than CompUpgrade");

  a_rsp_class_retry :
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_rsp_valid && m_rsp_class != '0 |->
                   m_rsp_opcode inside {`CVH_MRSP_RETRY_ACK, `CVH_MRSP_PCRD_GRANT})
  else $error("m_rsp_class on a message other than RetryAck or PCrdGrant");

  // ==========================================================================
  // Sources
  // ==========================================================================

  a_fast_grant_loaded :
  assert property (@(posedge clk) disable iff (!rst_n)
                   fg_valid && fg_ready |=> m_rsp_valid && m_rsp_opcode ==
  `CVH_MRSP_GRANT
  && m_rsp_htid == {`CVH_HTID_TRK, `CVH_TRK_W'($past(
      fg_trk
  ))})
  else $error("accepted fast Grant not in the output register");

  a_no_double_pick :
  assert property (@(posedge clk) disable iff (!rst_n)
                   pick_valid_reg && out_valid_reg && out_from_trk_reg |-> pick_trk_reg != out_trk_reg)
  else $error("one tracker picked twice before its message was sent");

  // The tracker keeps its flag and opcode until the message is sent
  a_msg_req_held :
  assert property (@(posedge clk) disable iff (!rst_n) pick_valid_reg |-> trk_msg_req[pick_trk_reg])
  else $error("tracker withdrew a picked message");

  a_msg_op_stable :
  assert property (@(posedge clk) disable iff (!rst_n) pick_valid_reg && $past(
      pick_valid_reg
  ) && $stable(
      pick_trk_reg
  ) |-> $stable(
      pick_op
  ))
  else $error("tracker changed the opcode of a picked message");

  // The egress reads vic_free_idx for the next WriteDataGo right after an allocation
  a_vic_idx_moves :
  assert property (@(posedge clk) disable iff (!rst_n)
                   vic_alloc_valid |=> !vic_free_valid || vic_free_idx != $past(
      vic_free_idx
  ))
  else $error("vic_free_idx still names the entry just allocated");

  // The offer may be withdrawn for new picks while a WriteDataGo already in the
  // output register waits, but the entry it names stays offered.
  a_vic_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n)
                   vic_alloc_valid |-> m_rsp_htid == {`CVH_HTID_VIC, `CVH_VIC_W'(vic_free_idx)})
  else $error("WriteDataGo names an entry that is not offered");

  // Input assumption: an ingress message is held until it is taken
  a_ing_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ing_msg_valid && !ing_msg_ready |=> ing_msg_valid
                   && $stable(
      {ing_msg_op, ing_msg_tgt, ing_msg_txn, ing_msg_class}
  ))
  else $error("ingress message changed before it was taken");

  a_ing_opcode :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ing_msg_valid |->
                   ing_msg_op inside {`CVH_MRSP_COMP, `CVH_MRSP_RETRY_ACK, `CVH_MRSP_PCRD_GRANT})
  else $error("ingress message with an opcode it never sends");

endmodule

bind cvh_egress cvh_egress_chk #(
    .TRACKERS(TRACKERS),
    .VICTIMS (VICTIMS)
) u_cvh_egress_chk (.*);
