// ============================================================================
// cvh_slice_inv.sv
// Induction invariants of the slice proof
// ============================================================================
`include "cvh_defs.vh"

// Read only by the prove_inv task of cvh_slice.sby. The owner compare of
// cvh_owner_chk is registered, so an induction run may start one cycle after
// an unchecked clash; these assertions state the same-cycle form and the
// chain structure that keeps one head per line.
module cvh_slice_inv #(
    parameter TRACKERS  = 8,
    parameter LINE_BUFS = 8,
    parameter ACKS      = 16
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic [          TRACKERS-1:0] valid,
    input logic [          TRACKERS-1:0] live,
    input logic [          TRACKERS-1:0] chain,
    input logic [          TRACKERS-1:0] tail,
    input logic [          TRACKERS-1:0] wack,
    input logic [          TRACKERS-1:0] wlb,
    input logic [          TRACKERS-1:0] wvic,
    input logic [TRACKERS*$clog2(TRACKERS)-1:0] pred,
    input logic [TRACKERS*`CVH_LA_W-1:0] la,
    input logic [              ACKS-1:0] ack_valid,
    input logic [    ACKS*`CVH_LA_W-1:0] ack_la,
    input logic [         LINE_BUFS-1:0] lb_det,
    input logic [LINE_BUFS*`CVH_LA_W-1:0] lb_la
);

  localparam LA_W = `CVH_LA_W;
  localparam TRK_W = $clog2(TRACKERS);

  wire [TRACKERS-1:0] head = live & ~chain & ~wack & ~wlb & ~wvic;

  logic clash;
  logic two_tails;
  logic bad_chain;

  always_comb begin
    clash     = 1'b0;
    two_tails = 1'b0;
    bad_chain = 1'b0;
    for (int a = 0; a < TRACKERS; a++) begin
      for (int b = a + 1; b < TRACKERS; b++) begin
        if (head[a] && head[b] && la[a*LA_W+:LA_W] == la[b*LA_W+:LA_W]) clash = 1'b1;
        if (valid[a] && valid[b] && tail[a] && tail[b] && la[a*LA_W+:LA_W] == la[b*LA_W+:LA_W]) begin
          two_tails = 1'b1;
        end
      end
      for (int k = 0; k < ACKS; k++) begin
        if (head[a] && ack_valid[k] && la[a*LA_W+:LA_W] == ack_la[k*LA_W+:LA_W]) clash = 1'b1;
      end
      for (int b = 0; b < LINE_BUFS; b++) begin
        if (head[a] && lb_det[b] && la[a*LA_W+:LA_W] == lb_la[b*LA_W+:LA_W]) clash = 1'b1;
      end

      // A chained entry waits on a valid entry of its line
      if (valid[a] && chain[a]
          && (!valid[pred[a*TRK_W+:TRK_W]] || la[pred[a*TRK_W+:TRK_W]*LA_W+:LA_W] != la[a*LA_W+:LA_W]
              || pred[a*TRK_W+:TRK_W] == TRK_W'(a))) begin
        bad_chain = 1'b1;
      end
    end
    for (int k = 0; k < ACKS; k++) begin
      for (int b = 0; b < LINE_BUFS; b++) begin
        if (ack_valid[k] && lb_det[b] && ack_la[k*LA_W+:LA_W] == lb_la[b*LA_W+:LA_W]) clash = 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      i_owner_now : assert (!clash);
      i_one_tail : assert (!two_tails);
      i_chain_valid : assert (!bad_chain);
    end
  end

endmodule

bind cvh_slice_prop cvh_slice_inv #(
    .TRACKERS (TRACKERS),
    .LINE_BUFS(TRACKERS),
    .ACKS     (16)
) u_inv (
    .clk      (clk),
    .rst_n    (rst_n),
    .valid    (u_slice.u_tracker.u_entry.valid_reg),
    .live     (u_slice.u_tracker.live),
    .chain    (u_slice.u_tracker.u_entry.chain_reg),
    .tail     (u_slice.u_tracker.u_entry.tail_reg),
    .wack     (u_slice.u_tracker.u_entry.wack_reg),
    .wlb      (u_slice.u_tracker.u_entry.wlb_reg),
    .wvic     (u_slice.u_tracker.u_entry.wvic_reg),
    .pred     (u_slice.u_tracker.u_entry.pred_reg),
    .la       (u_slice.trk_la),
    .ack_valid(u_slice.u_tracker.u_ack.valid_reg),
    .ack_la   (u_slice.u_tracker.u_ack.la_reg),
    .lb_det   (u_slice.lb_held),
    .lb_la    (u_slice.lb_la)
);
