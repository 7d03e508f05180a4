// ============================================================================
// cvh_sf_init.v
// Snoop-filter row clear after reset
// ============================================================================
`include "cvh_defs.vh"

module cvh_sf_init #(
    parameter ROWS = 2048
) (
    input  wire                                clk,
    input  wire                                rst_n,
    output wire                                active,
    output wire [`CVH_SF_ROW_ADDR_W(ROWS)-1:0] row,
    output wire                                done
);

  localparam ROW_W = `CVH_SF_ROW_ADDR_W(ROWS);
  localparam [ROW_W-1:0] LAST_ROW = (ROWS > 1) ? {ROW_W{1'b1}} : {ROW_W{1'b0}};

  reg [ROW_W-1:0] row_reg;
  reg             done_reg;

  // One row per cycle in every bank
  always @(posedge clk) begin
    if (!rst_n) begin
      row_reg  <= {ROW_W{1'b0}};
      done_reg <= 1'b0;
    end else if (!done_reg) begin
      row_reg <= row_reg + 1'b1;
      if (row_reg == LAST_ROW) begin
        done_reg <= 1'b1;
      end
    end
  end

  assign active = !done_reg;
  assign row    = row_reg;
  assign done   = done_reg;

endmodule
