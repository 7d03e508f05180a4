// ============================================================================
// cvh_sf_bank.v
// Snoop-filter bank RAM port
// ============================================================================
`include "cvh_defs.vh"

module cvh_sf_bank #(
    parameter ROWS  = 2048,
    parameter WIDTH = 876
) (
    input wire clk,

    // Initialization
    input wire                                init_active,
    input wire [`CVH_SF_ROW_ADDR_W(ROWS)-1:0] init_row,

    // Lookup read
    input  wire                                rd_en,
    input  wire [`CVH_SF_ROW_ADDR_W(ROWS)-1:0] rd_row,
    output wire [                   WIDTH-1:0] rd_data,

    // Queued write, data zero when wr_en is low
    input wire                                wr_en,
    input wire [`CVH_SF_ROW_ADDR_W(ROWS)-1:0] wr_row,
    input wire [                   WIDTH-1:0] wr_data
);

  localparam ROW_W = `CVH_SF_ROW_ADDR_W(ROWS);

  // The RAM address cannot be zero bits wide, so a bank of one row is given a
  // RAM of two. The second row is never addressed.
  localparam RAM_ROWS = (ROWS > 1) ? ROWS : 2;

  // Initialization writes the zero row, which holds 12 invalid entries with
  // valid check bits, through the same data input.
  wire             ram_en = init_active || rd_en || wr_en;
  wire             ram_we = init_active || wr_en;
  wire [ROW_W-1:0] ram_addr = init_active ? init_row : rd_en ? rd_row : wr_row;

  cvh_ram_1rw #(
      .WIDTH(WIDTH),
      .DEPTH(RAM_ROWS)
  ) u_ram (
      .clk  (clk),
      .en   (ram_en),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(wr_data),
      .rdata(rd_data)
  );

endmodule
