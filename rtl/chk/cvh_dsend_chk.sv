// ============================================================================
// cvh_dsend_chk.sv
// CompData output checks
// ============================================================================
`include "cvh_defs.vh"

module cvh_dsend_chk #(
    parameter TRACKERS = 64
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        lb_rd_data_valid,
    input logic                        dec_valid_reg,
    input logic                        m_dat_valid,
    input logic                        m_dat_ready,
    input logic [     `CVH_CORE_W-1:0] m_dat_tgt,
    input logic [      `CVH_TXN_W-1:0] m_dat_txn,
    input logic [     `CVH_HTID_W-1:0] m_dat_htid,
    input logic [    `CVH_STATE_W-1:0] m_dat_state,
    input logic                        m_dat_beat,
    input logic [     `CVH_DATA_W-1:0] m_dat_data,
    input logic                        m_dat_poison,
    input logic                        m_dat_opcode,
    input logic                        at_valid,
    input logic                        at_ready,
    input logic                        at_sent_valid,
    input logic [$clog2(TRACKERS)-1:0] at_sent_trk
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n); a_stable :
  assert property (m_dat_valid && !m_dat_ready |=> m_dat_valid && $stable(
      {m_dat_tgt, m_dat_txn, m_dat_htid, m_dat_state, m_dat_beat, m_dat_data, m_dat_poison}
  ))
  else $error("%m: m_dat dropped or changed before ready");

  a_read_latency :
  assert property (lb_rd_data_valid == dec_valid_reg)
  else $error("%m: line buffer data out of step with the read pipeline");

  // Beat 1 follows beat 0 of the same transaction
  logic                   open;
  logic [`CVH_HTID_W-1:0] open_htid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open <= 1'b0;
    end else if (m_dat_valid && m_dat_ready) begin
      open      <= !m_dat_beat && (m_dat_opcode == `CVH_MDAT_COMP_DATA);
      open_htid <= m_dat_htid;
    end
  end

  // AtomicData is one beat, zero-extended old value
  a_atomic_beat :
  assert property (m_dat_valid && (m_dat_opcode == `CVH_MDAT_ATOMIC) |->
                   !m_dat_beat && (m_dat_state == `CVH_GSTATE_I) && (m_dat_data[255:64] == '0))
  else $error("%m: malformed AtomicData to htid %h", m_dat_htid);

  // CompData comes from a line buffer, AtomicData names its tracker
  a_htid_kind :
  assert property (m_dat_valid |-> m_dat_htid[`CVH_HTID_KIND] ==
                   ((m_dat_opcode == `CVH_MDAT_ATOMIC) ? `CVH_HTID_TRK : `CVH_HTID_LB))
  else $error("%m: %s with htid %h", (m_dat_opcode == `CVH_MDAT_ATOMIC) ? "AtomicData" : "CompData",
              m_dat_htid);

  a_beat_order :
  assert property (m_dat_valid |-> (m_dat_beat == open) && (!open || m_dat_htid == open_htid))
  else $error("%m: beat %0d of htid %h out of order", m_dat_beat, m_dat_htid);

  // The sent report follows each AtomicData handshake and nothing else
  logic                        at_hs_reg;
  logic [$clog2(TRACKERS)-1:0] at_hs_trk_reg;

  always_ff @(posedge clk) begin
    at_hs_reg     <= rst_n && m_dat_valid && m_dat_ready && (m_dat_opcode == `CVH_MDAT_ATOMIC);
    at_hs_trk_reg <= m_dat_htid[$clog2(TRACKERS)-1:0];
  end

  a_at_sent :
  assert property (at_sent_valid == at_hs_reg && (!at_sent_valid || at_sent_trk == at_hs_trk_reg))
  else $error("%m: AtomicData sent report %0d for tracker %0d out of step with m_dat",
              at_sent_valid, at_sent_trk);

  // AtomicData waits at most 8 cycles with m_dat_ready high: at most five
  // beats started ahead of it and three cycles of the read pipeline
  localparam int AT_WAIT_MAX = 8;
  int at_wait;

  always_ff @(posedge clk) begin
    if (!rst_n || !at_valid || at_ready) begin
      at_wait <= 0;
    end else if (m_dat_ready) begin
      at_wait <= at_wait + 1;
    end
  end

  a_atomic_turn :
  assert property (at_valid && !at_ready && m_dat_ready |-> at_wait < AT_WAIT_MAX)
  else $error("%m: AtomicData waited %0d cycles with m_dat_ready high", at_wait + 1);

endmodule

bind cvh_dsend cvh_dsend_chk #(
    .TRACKERS(TRACKERS)
) u_dsend_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .lb_rd_data_valid(lb_rd_data_valid),
    .dec_valid_reg   (dec_valid_reg),
    .m_dat_valid     (m_dat_valid),
    .m_dat_ready     (m_dat_ready),
    .m_dat_tgt       (m_dat_tgt),
    .m_dat_txn       (m_dat_txn),
    .m_dat_htid      (m_dat_htid),
    .m_dat_state     (m_dat_state),
    .m_dat_beat      (m_dat_beat),
    .m_dat_data      (m_dat_data),
    .m_dat_poison    (m_dat_poison),
    .m_dat_opcode    (m_dat_opcode),
    .at_valid        (at_valid),
    .at_ready        (at_ready),
    .at_sent_valid   (at_sent_valid),
    .at_sent_trk     (at_sent_trk)
);
