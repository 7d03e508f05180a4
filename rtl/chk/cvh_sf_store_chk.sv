// ============================================================================
// cvh_sf_store_chk.sv
// Assertions for the snoop-filter write queue
// ============================================================================

module cvh_sf_store_chk #(
    parameter SF_SETS     = 8192,
    parameter QUEUE_SLOTS = 3,
    parameter ROW_W       = 876
) (
    input logic clk,
    input logic rst_n,
    input logic init_active,
    input logic p1_valid_reg,
    // Only the bank bits are read
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [$clog2(SF_SETS)-1:0] p1_set_reg,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic wq_push_any,
    input logic [3:0] wq_drain,
    input logic [4*ROW_W-1:0] wq_drain_data,
    input logic wq_match_hit,
    input logic [$clog2(QUEUE_SLOTS)-1:0] wq_match_slot,
    input logic [QUEUE_SLOTS-1:0] wq_slot_valid,
    input logic [QUEUE_SLOTS-1:0] wq_fill,
    input logic [QUEUE_SLOTS-1:0] wq_load,
    input logic p2_byp_reg,
    input logic [$clog2(QUEUE_SLOTS)-1:0] p2_byp_slot_reg
);

  // ==========================================================================
  // Write queues
  // ==========================================================================

  // Three slots hold every queued row, because a bank drains whenever it is
  // not read and P0 keeps four rows of a bank queued or in flight at most.
  wire [1:0] drains = 2'(wq_drain[0]) + 2'(wq_drain[1]) + 2'(wq_drain[2]) + 2'(wq_drain[3]);
  wire [2:0] queued = 3'($countones(wq_slot_valid));

  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
                   wq_push_any |-> queued - 3'(drains) < 3'(QUEUE_SLOTS));

  a_push_filled :
  assert property (@(posedge clk) disable iff (!rst_n) wq_push_any |-> $onehot(wq_fill));

  // The slot matched in P1 is read in P2, so it must not be refilled between
  a_bypass_slot_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
                   p1_valid_reg && wq_match_hit |-> wq_slot_valid[wq_match_slot] &&
                   !wq_fill[wq_match_slot] && !wq_load[wq_match_slot] &&
                   !wq_drain[p1_set_reg[1:0]]);

  // Free slots load the push data in every cycle, so P2 must read a valid one
  logic p2_read_reg;
  always_ff @(posedge clk) p2_read_reg <= rst_n && p1_valid_reg;

  a_bypass_slot_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
                   p2_read_reg && p2_byp_reg |-> wq_slot_valid[p2_byp_slot_reg]);

  genvar g;
  generate
    for (g = 0; g < 4; g++) begin : g_queue
      a_no_drain_during_init :
      assert property (@(posedge clk) disable iff (!rst_n) init_active |-> !wq_drain[g]);

      a_drain_not_read :
      assert property (@(posedge clk) disable iff (!rst_n)
                       wq_drain[g] |-> !(p1_valid_reg && p1_set_reg[1:0] == g));

      // Initialization writes the bank through the same data input
      a_drain_data_zero :
      assert property (@(posedge clk) disable iff (!rst_n)
                       !wq_drain[g] |-> wq_drain_data[g*ROW_W+:ROW_W] == '0);
    end
  endgenerate

endmodule

bind cvh_sf_store cvh_sf_store_chk #(
    .SF_SETS    (SF_SETS),
    .QUEUE_SLOTS(SLOTS),
    .ROW_W      (CODE_ROW_W)
) u_cvh_sf_store_chk (
    .*,
    .p1_valid_reg (rd_valid),
    .p1_set_reg   (rd_set),
    .wq_push_any  (wr_valid),
    .wq_slot_valid(u_wqueue.valid_reg),
    .wq_fill      (u_wqueue.fill),
    .wq_load      (u_wqueue.load)
);
