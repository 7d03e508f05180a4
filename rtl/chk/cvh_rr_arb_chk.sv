// ============================================================================
// cvh_rr_arb_chk.sv
// Round-robin order checks
// ============================================================================
module cvh_rr_arb_chk #(
    parameter N = 4
) (
    input logic                                 clk,
    input logic                                 rst_n,
    input logic [                        N-1:0] req,
    input logic                                 advance,
    input logic                                 grant_valid,
    input logic [                        N-1:0] grant,
    input logic [((N > 1) ? $clog2(N) : 1)-1:0] grant_idx
);

  localparam IDX_W = (N > 1) ? $clog2(N) : 1;

  // Reference order
  logic             have_last_reg;
  logic [IDX_W-1:0] last_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      have_last_reg <= 1'b0;
      last_reg      <= '0;
    end else if (advance && grant_valid) begin
      have_last_reg <= 1'b1;
      last_reg      <= grant_idx;
    end
  end

  // First requester after the last grant, wrapping, else the lowest
  function automatic logic [N-1:0] expected(input logic [N-1:0] requests, input logic have_last,
                                            input int last);
    expected = '0;
    for (int step = 1; step <= N; step++) begin
      if (requests[have_last ? (last + step) % N : step - 1]) begin
        expected[have_last ? (last + step) % N : step - 1] = 1'b1;
        return expected;
      end
    end
  endfunction

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  a_grant_valid :
  assert property (grant_valid == (|req))
  else $error("%m: grant_valid disagrees with the requests");

  a_grant_order :
  assert property (grant_valid |-> grant == expected(req, have_last_reg, int'(last_reg)))
  else $error("%m: grant %h out of round-robin order after %0d", grant, last_reg);

  a_grant_idx :
  assert property (grant_valid |-> grant[grant_idx])
  else $error("%m: grant_idx %0d does not name the grant", grant_idx);

endmodule

bind cvh_rr_arb cvh_rr_arb_chk #(
    .N(N)
) u_rr_arb_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .req        (req),
    .advance    (advance),
    .grant_valid(grant_valid),
    .grant      (grant),
    .grant_idx  (grant_idx)
);
