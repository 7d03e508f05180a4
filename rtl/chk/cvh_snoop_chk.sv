// ============================================================================
// cvh_snoop_chk.sv
// Assertions for the snoop sender and response lane
// ============================================================================
`include "cvh_defs.vh"

module cvh_snoop_chk #(
    parameter  TRACKERS = 64,
    parameter  VICTIMS  = 64,
    localparam TRK_W    = $clog2(TRACKERS),
    localparam VIC_W    = $clog2(VICTIMS),
    localparam OUT_W    = (VIC_W > TRK_W) ? VIC_W : TRK_W
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic [    `CVH_SLICE_W-1:0] slice_id,
    input logic [        TRACKERS-1:0] trk_snp_req,
    input logic                        pick_valid_reg,
    input logic [$clog2(TRACKERS)-1:0] pick_trk_reg,
    input logic                        out_valid_reg,
    input logic [           OUT_W-1:0] out_trk_reg,
    input logic                        out_vic_reg,
    input logic [         VICTIMS-1:0] vic_snp_req,
    input logic                        vpick_valid_reg,
    input logic [ $clog2(VICTIMS)-1:0] vpick_vic_reg,
    input logic                        m_snp_valid,
    input logic                        m_snp_ready,
    input logic [   `CVH_SNP_OP_W-1:0] m_snp_opcode,
    input logic [       `CVH_PA_W-1:0] m_snp_addr,
    input logic [      `CVH_CORES-1:0] m_snp_targets,
    input logic [     `CVH_HTID_W-1:0] m_snp_htid,
    input logic [     `CVH_CORE_W-1:0] m_snp_fwd_core,
    input logic [      `CVH_TXN_W-1:0] m_snp_fwd_txn,
    input logic                        s_rsp_valid,
    input logic                        s_rsp_ready,
    input logic [  `CVH_RSP_SLOTS-1:0] s_rsp_slot_valid,
    input logic                        s_rsp_crd,
    input logic [  `CVH_RSP_SLOTS-1:0] rsp_valid,
    input logic [  `CVH_RSP_SLOTS-1:0] rsp_fwded,
    input logic [  `CVH_RSP_SLOTS-1:0] ack_valid
);

  // ==========================================================================
  // Snoop channel
  // ==========================================================================

  function automatic logic [`CVH_SLICE_W-1:0] slice_of(input logic [`CVH_LA_W-1:0] la);
    logic [`CVH_SLICE_W-1:0] fold;
    fold = '0;
    for (int i = 0; i < 13; i++) begin
      fold ^= la[3*i+3+:3];
    end
    return la[2:0] ^ fold;
  endfunction

  a_snp_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n) m_snp_valid && !m_snp_ready |=> m_snp_valid)
  else $error("m_snp_valid dropped before m_snp_ready");

  a_snp_payload_stable :
  assert property (@(posedge clk) disable iff (!rst_n) m_snp_valid && !m_snp_ready |=> $stable(
      {m_snp_opcode, m_snp_addr, m_snp_targets, m_snp_htid, m_snp_fwd_core, m_snp_fwd_txn}
  ))
  else $error("m_snp payload changed before m_snp_ready");

  a_snp_has_target :
  assert property (@(posedge clk) disable iff (!rst_n) m_snp_valid |-> m_snp_targets != '0)
  else $error("snoop with no target core");

  a_snp_line_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_snp_valid |-> m_snp_addr[`CVH_LINE_OFS_W-1:0] == '0)
  else $error("snoop address not line aligned");

  a_snp_own_slice :
  assert property (@(posedge clk) disable iff (!rst_n) m_snp_valid |-> slice_of(
      m_snp_addr[`CVH_PA_W-1:`CVH_LINE_OFS_W]
  ) == slice_id)
  else $error("snoop address belongs to another slice");

  // Only SnpRecall and SnpInvalidateSet name a victim entry
  a_snp_htid_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_snp_valid |-> (m_snp_htid[`CVH_HTID_KIND] == `CVH_HTID_VIC)
                   == (m_snp_opcode == `CVH_SNP_RECALL || m_snp_opcode == `CVH_SNP_INV_SET))
  else $error("snoop htid kind does not match its opcode");

  a_snp_opcode_known :
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_snp_valid |-> m_snp_opcode <= `CVH_SNP_INV_SET)
  else $error("unknown snoop opcode");

  // One tracker is never in the pick and output registers together
  a_snp_no_double_pick :
  assert property (@(posedge clk) disable iff (!rst_n)
                   pick_valid_reg && out_valid_reg && !out_vic_reg
                   |-> OUT_W'(pick_trk_reg) != out_trk_reg)
  else $error("one tracker picked twice before its snoop was sent");

  a_recall_no_double_pick :
  assert property (@(posedge clk) disable iff (!rst_n)
                   vpick_valid_reg && out_valid_reg && out_vic_reg
                   |-> OUT_W'(vpick_vic_reg) != out_trk_reg)
  else $error("one victim entry picked twice before its recall was sent");

  // The tracker or victim entry keeps its flag up until the snoop is sent
  a_snp_req_held :
  assert property (@(posedge clk) disable iff (!rst_n)
                   out_valid_reg && !out_vic_reg |-> trk_snp_req[out_trk_reg[TRK_W-1:0]])
  else $error("tracker withdrew a snoop that is being sent");

  a_recall_req_held :
  assert property (@(posedge clk) disable iff (!rst_n)
                   out_valid_reg && out_vic_reg |-> vic_snp_req[out_trk_reg[VIC_W-1:0]])
  else $error("victim entry withdrew a recall that is being sent");

  // ==========================================================================
  // Response lane
  // ==========================================================================

  // Input assumption: the crossbar never offers a transfer the slice is not ready for
  a_rsp_no_valid_unready :
  assert property (@(posedge clk) disable iff (!rst_n) s_rsp_valid |-> s_rsp_ready)
  else $error("s_rsp_valid while s_rsp_ready is low");

  a_rsp_slot_present :
  assert property (@(posedge clk) disable iff (!rst_n) s_rsp_valid |-> s_rsp_slot_valid != '0)
  else $error("s_rsp transfer with no message");

  // Credits held by the sender: returned pulses minus transfers
  logic [3:0] rsp_credits;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rsp_credits <= '0;
    end else begin
      rsp_credits <= rsp_credits + 4'(s_rsp_crd) - 4'(s_rsp_valid && s_rsp_ready);
    end
  end

  a_rsp_credit_spent :
  assert property (@(posedge clk) disable iff (!rst_n)
                   s_rsp_valid && s_rsp_ready |-> rsp_credits != '0)
  else $error("s_rsp transfer without a credit");

  a_rsp_credit_bound :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_credits <= `CVH_CRD_RSP)
  else $error("more s_rsp credits returned than the lane holds");

  a_rsp_fwded_is_rsp :
  assert property (@(posedge clk) disable iff (!rst_n) (rsp_fwded & ~rsp_valid) == '0)
  else $error("rsp_fwded without rsp_valid");

  a_rsp_one_kind :
  assert property (@(posedge clk) disable iff (!rst_n) (rsp_valid & ack_valid) == '0)
  else $error("one slot decoded as both a snoop response and a CompAck");

endmodule

bind cvh_snoop cvh_snoop_chk #(
    .TRACKERS(TRACKERS),
    .VICTIMS (VICTIMS)
) u_cvh_snoop_chk (.*);
