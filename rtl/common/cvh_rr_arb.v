// ============================================================================
// cvh_rr_arb.v
// Round-robin arbiter
// ============================================================================
module cvh_rr_arb #(
    parameter N = 4
) (
    input  wire                                 clk,
    input  wire                                 rst_n,
    input  wire [                        N-1:0] req,
    input  wire                                 advance,
    output wire                                 grant_valid,
    output wire [                        N-1:0] grant,
    output reg  [((N > 1) ? $clog2(N) : 1)-1:0] grant_idx
);

  localparam IDX_W = (N > 1) ? $clog2(N) : 1;

  // Requests above the last grant win first
  reg  [N-1:0] mask_reg;
  wire [N-1:0] req_masked = req & mask_reg;
  wire [N-1:0] grant_masked = req_masked & (~req_masked + {{(N - 1) {1'b0}}, 1'b1});
  wire [N-1:0] grant_plain = req & (~req + {{(N - 1) {1'b0}}, 1'b1});

  assign grant_valid = |req;
  assign grant       = (|req_masked) ? grant_masked : grant_plain;

  // One-hot to index
  integer i;
  always @* begin
    grant_idx = {IDX_W{1'b0}};
    for (i = 0; i < N; i = i + 1) begin
      if (grant[i]) grant_idx = grant_idx | i[IDX_W-1:0];
    end
  end

  // Priority update. Bit j is the OR of grant below j, built as a log-depth
  // prefix OR because a serial chain of 64 took most of the cycle.
  reg     [N-1:0] mask_next;
  integer         level;
  always @* begin
    mask_next = grant << 1;
    for (level = 1; level < N; level = level * 2) begin
      mask_next = mask_next | (mask_next << level);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      mask_reg <= {N{1'b0}};
    end else if (advance && grant_valid) begin
      mask_reg <= mask_next;
    end
  end

endmodule
