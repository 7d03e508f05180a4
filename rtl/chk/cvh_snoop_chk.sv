// ============================================================================
// cvh_snoop_chk.sv
// Assertions for the snoop sender and response lane
// ============================================================================
`include "cvh_defs.vh"

module cvh_snoop_chk #(
    parameter  TRACKERS  = 64,
    parameter  VICTIMS   = 64,
    parameter  LINE_BUFS = 64,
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
    input logic [  `CVH_RSP_SLOTS-1:0] ack_valid,

    // Response intake refusals and their record
    input logic [`CVH_RSP_SLOTS*`CVH_RSP_OP_W-1:0] s_rsp_opcode,
    input logic [  `CVH_RSP_SLOTS*`CVH_HTID_W-1:0] s_rsp_htid,
    input logic [  `CVH_RSP_SLOTS*`CVH_CORE_W-1:0] s_rsp_src,
    input logic [                   VICTIMS-1:0] vic_recalling,
    input logic [                   VICTIMS-1:0] vic_collecting,
    input logic [                 LINE_BUFS-1:0] lb_held,
    input logic [                 LINE_BUFS-1:0] lb_acking,
    input logic [      LINE_BUFS*`CVH_CORE_W-1:0] lb_src,
    input logic [                           1:0] proto_err_count,
    input logic [                           3:0] proto_err_code,
    input logic                                  proto_err_named,
    input logic [                `CVH_HTID_W-1:0] proto_err_htid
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

  // ==========================================================================
  // Protocol error record of the response intake
  // ==========================================================================

  localparam LB_W = $clog2(LINE_BUFS);

  // Refusals made at the intake, per slot, and the record the first one
  // makes on its own. Messages to a known tracker are judged by the tracker.
  logic [`CVH_RSP_SLOTS-1:0] slot_bad;
  logic [`CVH_RSP_SLOTS*4-1:0] slot_code;
  logic [`CVH_RSP_SLOTS-1:0] slot_named;
  logic                     bad_any;
  logic [              1:0] bad_count;
  logic [              3:0] bad_code;
  logic                     bad_named;
  logic [  `CVH_HTID_W-1:0] bad_htid;

  always_comb begin
    for (int j = 0; j < `CVH_RSP_SLOTS; j++) begin
      logic [  `CVH_HTID_W-1:0] htid;
      logic [`CVH_RSP_OP_W-1:0] opcode;
      logic                     recall;
      logic                     open;
      logic                     held;
      logic                     acked;
      htid   = s_rsp_htid[j*`CVH_HTID_W+:`CVH_HTID_W];
      opcode = s_rsp_opcode[j*`CVH_RSP_OP_W+:`CVH_RSP_OP_W];
      recall = int'(htid[`CVH_VIC_W-1:0]) < VICTIMS && vic_recalling[htid[VIC_W-1:0]];
      open   = int'(htid[`CVH_VIC_W-1:0]) < VICTIMS
               && ((recall && !vic_snp_req[htid[VIC_W-1:0]]) || vic_collecting[htid[VIC_W-1:0]]);
      held   = int'(htid[`CVH_LB_W-1:0]) < LINE_BUFS && lb_held[htid[LB_W-1:0]];
      acked  = opcode == `CVH_RSP_COMP_ACK && int'(htid[`CVH_LB_W-1:0]) < LINE_BUFS
               && lb_acking[htid[LB_W-1:0]]
               && lb_src[htid[LB_W-1:0]*`CVH_CORE_W+:`CVH_CORE_W] == s_rsp_src[j*`CVH_CORE_W+:`CVH_CORE_W];
      slot_named[j]       = 1'b0;
      slot_code[j*4+:4]   = 4'd3;
      case (htid[`CVH_HTID_KIND])
        `CVH_HTID_TRK: begin
          slot_bad[j]       = int'(htid[`CVH_TRK_W-1:0]) >= TRACKERS || opcode > `CVH_RSP_SNP_FWDED;
          slot_code[j*4+:4] = (int'(htid[`CVH_TRK_W-1:0]) >= TRACKERS) ? 4'd4 : 4'd3;
        end
        `CVH_HTID_VIC: begin
          slot_bad[j] = (opcode == `CVH_RSP_SNP_RESP) ? !open : 1'b1;
          if (opcode <= `CVH_RSP_SNP_FWDED) begin
            slot_code[j*4+:4] = recall ? 4'd5 : 4'd4;
          end
        end
        `CVH_HTID_LB: begin
          slot_bad[j]       = !acked;
          slot_code[j*4+:4] = (opcode > `CVH_RSP_SNP_FWDED) ? 4'd3 : held ? 4'd5 : 4'd4;
          slot_named[j]     = (opcode <= `CVH_RSP_SNP_FWDED) && held;
        end
        default: begin
          slot_bad[j]       = 1'b1;
          slot_code[j*4+:4] = 4'd4;
        end
      endcase
      slot_bad[j] = slot_bad[j] && s_rsp_valid && s_rsp_ready && s_rsp_slot_valid[j];
    end
  end

  always_comb begin
    bad_any   = 1'b0;
    bad_count = '0;
    bad_code  = 4'd3;
    bad_named = 1'b0;
    bad_htid  = '0;
    for (int j = `CVH_RSP_SLOTS - 1; j >= 0; j--) begin
      if (slot_bad[j]) begin
        bad_code  = slot_code[j*4+:4];
        bad_named = slot_named[j];
        bad_htid  = s_rsp_htid[j*`CVH_HTID_W+:`CVH_HTID_W];
      end
      bad_any   = bad_any || slot_bad[j];
      bad_count = bad_count + 2'(slot_bad[j]);
    end
  end

  a_proto_count :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 proto_err_count == $past(bad_count))
  else $error("response intake counted %0d refusals, expected %0d", proto_err_count, $past(bad_count));

  a_proto_one_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
                   bad_any |=> proto_err_code == $past(bad_code) && proto_err_named == $past(bad_named)
                   && (!proto_err_named || proto_err_htid == $past(bad_htid)))
  else $error("response intake record mixes the fields of two slots");

endmodule

bind cvh_snoop cvh_snoop_chk #(
    .TRACKERS (TRACKERS),
    .VICTIMS  (VICTIMS),
    .LINE_BUFS(LINE_BUFS)
) u_cvh_snoop_chk (.*);
