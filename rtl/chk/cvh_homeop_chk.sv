// ============================================================================
// cvh_homeop_chk.sv
// Far atomic and I/O line operation checks
// ============================================================================
`include "cvh_defs.vh"

module cvh_homeop_chk #(
    parameter TRACKERS = 64
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        lb_rd_valid,
    input logic                        cp_rd_valid,
    input logic                        vd_wr_valid,
    input logic                        cp_wr_valid,
    input logic                        vic_free_valid,
    input logic                        egr_vic_alloc_valid,
    input logic                        hop_vic_alloc_valid,
    input logic [        TRACKERS-1:0] hop_home,
    input logic [        TRACKERS-1:0] hop_hold,
    input logic                        at_valid,
    input logic                        at_ready,
    input logic [$clog2(TRACKERS)-1:0] at_trk,
    input logic [     `CVH_DATA_W-1:0] at_data,
    input logic                        at_poison,
    input logic                        at_send,
    input logic                        dsend_at_ready,
    input logic                        m_dat_valid,
    input logic                        m_dat_ready,
    input logic [  `CVH_MDAT_OP_W-1:0] m_dat_opcode,
    input logic [     `CVH_HTID_W-1:0] m_dat_htid,
    input logic                        io_req_valid,
    input logic                        io_req_ready,
    input logic                        io_cpl_valid,
    input logic                        io_cpl_ready,
    input logic [   `CVH_IO_TAG_W-1:0] io_cpl_tag,
    input logic                        io_cpl_write,
    input logic                        io_cpl_beat,
    input logic [     `CVH_DATA_W-1:0] io_cpl_data,
    input logic                        io_cpl_poison,
    input logic                        cp_writing,
    input logic                        hop_vd_hold,
    input logic                        s_dat_crd,
    input logic [        TRACKERS-1:0] snp_got,
    input logic                        drsp_valid,
    input logic [$clog2(TRACKERS)-1:0] drsp_trk,
    input logic                        drsp_refused
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // ==========================================================================
  // Shared ports
  // ==========================================================================

  a_lb_port :
  assert property (!(lb_rd_valid && cp_rd_valid))
  else $error("%m: copy read and CompData read on the line buffer together");

  a_vd_port :
  assert property (!(vd_wr_valid && cp_wr_valid))
  else $error("%m: copy write and intake write on the victim data together");

  a_vic_offer :
  assert property (hop_vic_alloc_valid |-> vic_free_valid && !egr_vic_alloc_valid)
  else $error("%m: victim entry taken for a copy without the offer");

  a_hold_home :
  assert property ((hop_hold & ~hop_home) == '0)
  else $error("%m: release held for an entry that is not a home operation");

  // The copy yields the victim data port at most 15 cycles: 4 before the
  // credit hold, then the 3 beats already taken and the 8 beats of the four
  // messages the crossbar may still hold credits for. The hold itself lasts
  // those 11 cycles and the 2 of the write.
  localparam int COPY_WAIT_MAX = 15;
  localparam int CRD_HOLD_MAX = 13;
  int copy_wait;
  int crd_hold_run;

  always_ff @(posedge clk) begin
    if (!rst_n || !cp_writing) begin
      copy_wait <= 0;
    end else if (vd_wr_valid) begin
      copy_wait <= copy_wait + 1;
    end
    if (!rst_n || !hop_vd_hold) begin
      crd_hold_run <= 0;
    end else begin
      crd_hold_run <= crd_hold_run + 1;
    end
  end

  a_copy_turn :
  assert property (cp_writing && vd_wr_valid |-> copy_wait < COPY_WAIT_MAX)
  else $error("%m: victim write of a copy waited %0d cycles", copy_wait + 1);

  a_crd_hold_length :
  assert property (hop_vd_hold |-> crd_hold_run < CRD_HOLD_MAX)
  else $error("%m: s_dat credits held back for %0d cycles", crd_hold_run + 1);

  a_crd_hold :
  assert property (hop_vd_hold |=> !s_dat_crd)
  else $error("%m: s_dat credit returned during a hold");

  // ==========================================================================
  // Handshakes
  // ==========================================================================

  a_at_stable :
  assert property (at_valid && !at_ready |=> at_valid && $stable({at_trk, at_data, at_poison}))
  else $error("%m: AtomicData dropped or changed before it was taken");

  // The sequencer lets go of AtomicData exactly when cvh_dsend takes it
  a_at_taken :
  assert property ((at_valid && at_ready) == (at_send && dsend_at_ready))
  else $error("%m: AtomicData of tracker %0d let go by the sequencer %0d, taken by cvh_dsend %0d",
              at_trk, at_valid && at_ready, at_send && dsend_at_ready);

  // A far atomic holds its tracker until the m_dat handshake of its AtomicData
  localparam int TRK_W = $clog2(TRACKERS);
  logic [TRACKERS-1:0] at_owed;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      at_owed <= '0;
    end else begin
      if (m_dat_valid && m_dat_ready && (m_dat_opcode == `CVH_MDAT_ATOMIC)) begin
        at_owed[m_dat_htid[TRK_W-1:0]] <= 1'b0;
      end
      if (at_send && dsend_at_ready) begin
        at_owed[at_trk] <= 1'b1;
      end
    end
  end

  a_at_end :
  assert property ((at_owed & ~hop_hold) == '0)
  else $error("%m: far atomic released while its AtomicData waits at m_dat (trackers %h)",
              at_owed & ~hop_hold);

  a_cpl_stable :
  assert property (io_cpl_valid && !io_cpl_ready |=> io_cpl_valid && $stable(
      {io_cpl_tag, io_cpl_write, io_cpl_beat, io_cpl_data, io_cpl_poison}
  ))
  else $error("%m: I/O completion dropped or changed before ready");

  a_req_ready :
  assert property (io_req_valid && !io_req_ready |=> io_req_valid)
  else $error("%m: bridge withdrew a line operation before ready");

  // Read completions are two beats of one tag, never interleaved
  logic                     open;
  logic [`CVH_IO_TAG_W-1:0] open_tag;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open <= 1'b0;
    end else if (io_cpl_valid && io_cpl_ready) begin
      open     <= !io_cpl_write && !io_cpl_beat;
      open_tag <= io_cpl_tag;
    end
  end

  a_cpl_order :
  assert property (io_cpl_valid |-> (io_cpl_write ? !open && !io_cpl_beat : io_cpl_beat == open)
                   && (!open || io_cpl_tag == open_tag))
  else $error("%m: completion beat %0d of tag %0d out of order", io_cpl_beat, io_cpl_tag);

  // ==========================================================================
  // Snoop data of home operations
  // ==========================================================================

  // A line of snoop data is complete only in the cycle its tracker takes the
  // SnpRespData, so data of a refused answer is never used
  logic [TRACKERS-1:0] got_prev_reg;
  logic                got_untaken;

  always_ff @(posedge clk) begin
    got_prev_reg <= rst_n ? snp_got : '0;
  end

  always_comb begin
    got_untaken = 1'b0;
    for (int t = 0; t < TRACKERS; t++) begin
      if (snp_got[t] && !got_prev_reg[t]
          && !(drsp_valid && !drsp_refused && drsp_trk == $clog2(TRACKERS)'(t))) begin
        got_untaken = 1'b1;
      end
    end
  end

  a_snp_got_taken :
  assert property (!got_untaken)
  else $error("%m: snoop data kept from a SnpRespData its tracker did not take");

endmodule

bind cvh_slice cvh_homeop_chk #(
    .TRACKERS(TRACKERS)
) u_homeop_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .lb_rd_valid        (lb_rd_valid),
    .cp_rd_valid        (cp_rd_valid),
    .vd_wr_valid        (vd_wr_valid),
    .cp_wr_valid        (cp_wr_valid),
    .vic_free_valid     (vic_free_valid),
    .egr_vic_alloc_valid(egr_vic_alloc_valid),
    .hop_vic_alloc_valid(hop_vic_alloc_valid),
    .hop_home           (hop_home),
    .hop_hold           (hop_hold),
    .at_valid           (at_valid),
    .at_ready           (at_ready),
    .at_trk             (at_trk),
    .at_data            (at_data),
    .at_poison          (at_poison),
    .at_send            (at_send),
    .dsend_at_ready     (dsend_at_ready),
    .m_dat_valid        (m_dat_valid),
    .m_dat_ready        (m_dat_ready),
    .m_dat_opcode       (m_dat_opcode),
    .m_dat_htid         (m_dat_htid),
    .io_req_valid       (io_req_valid),
    .io_req_ready       (io_req_ready),
    .io_cpl_valid       (io_cpl_valid),
    .io_cpl_ready       (io_cpl_ready),
    .io_cpl_tag         (io_cpl_tag),
    .io_cpl_write       (io_cpl_write),
    .io_cpl_beat        (io_cpl_beat),
    .io_cpl_data        (io_cpl_data),
    .io_cpl_poison      (io_cpl_poison),
    .cp_writing         (u_homeop.writing),
    .hop_vd_hold        (hop_vd_hold),
    .s_dat_crd          (s_dat_crd),
    .snp_got            (hop_snp_got),
    .drsp_valid         (drsp_valid),
    .drsp_trk           (drsp_trk),
    .drsp_refused       (u_tracker.drsp_refused)
);
