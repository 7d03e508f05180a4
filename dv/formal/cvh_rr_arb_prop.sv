// ============================================================================
// cvh_rr_arb_prop.sv
// Formal properties of the round-robin arbiter
// ============================================================================
module cvh_rr_arb_prop #(
    parameter N = 4
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic [        N-1:0] req,
    input logic                 advance,
    input logic [$clog2(N)-1:0] watch
);

  localparam IDX_W = $clog2(N);
  localparam CNT_W = $clog2(N + 1);

  logic             grant_valid;
  logic [  N-1:0]   grant;
  logic [IDX_W-1:0] grant_idx;

  cvh_rr_arb #(
      .N(N)
  ) u_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (req),
      .advance    (advance),
      .grant_valid(grant_valid),
      .grant      (grant),
      .grant_idx  (grant_idx)
  );

  // ==========================================================================
  // Environment
  // ==========================================================================

  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
  end

  // The watched requester is fixed for the run, every other input is free
  m_watch_stable :
  assume property (@(posedge clk) disable iff (!rst_n) watch == $past(watch));

  // ==========================================================================
  // Grant
  // ==========================================================================

  a_one_hot :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (grant & (grant - 1'b1)) == '0 && (grant_valid == (grant != '0)));

  a_to_requester :
  assert property (@(posedge clk) disable iff (!rst_n) (grant & ~req) == '0);

  a_valid :
  assert property (@(posedge clk) disable iff (!rst_n) grant_valid == (|req));

  a_index :
  assert property (@(posedge clk) disable iff (!rst_n) !grant_valid || grant[grant_idx]);

  // ==========================================================================
  // Progress
  // ==========================================================================

  // Grants taken by other requesters while the watched request is held. The
  // count clears when the watched request drops or its own grant is taken.
  logic [CNT_W-1:0] passed_over;

  always_ff @(posedge clk) begin
    if (!rst_n || !req[watch] || (advance && grant[watch])) begin
      passed_over <= '0;
    end else if (advance && grant_valid) begin
      passed_over <= passed_over + 1'b1;
    end
  end

  a_progress :
  assert property (@(posedge clk) disable iff (!rst_n) passed_over <= CNT_W'(N - 1));

  // The bound is reached
  c_last_turn :
  cover property (@(posedge clk) disable iff (!rst_n)
                  passed_over == CNT_W'(N - 1) && advance && grant[watch]);

  // ==========================================================================
  // Induction invariants
  // ==========================================================================

  // The mask is set above the last grant taken, or empty when that grant was
  // the top requester or none has been taken. Each grant to another requester
  // moves the last grant at least one step nearer the watched one.
  logic [CNT_W-1:0] above_last;
  logic [IDX_W-1:0] last;
  logic [CNT_W-1:0] distance;

  always_comb begin
    above_last = '0;
    for (int bit_index = 0; bit_index < N; bit_index++) begin
      above_last = above_last + CNT_W'(u_arb.mask_reg[bit_index]);
    end
  end

  assign last     = IDX_W'(N - 1 - above_last);
  assign distance = (watch == last) ? CNT_W'(N) : CNT_W'((watch + N - last) % N);

  a_mask_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !u_arb.mask_reg[0] && ((u_arb.mask_reg << 1) & ~u_arb.mask_reg) == '0);

  a_distance :
  assert property (@(posedge clk) disable iff (!rst_n) passed_over + distance <= CNT_W'(N));

endmodule
