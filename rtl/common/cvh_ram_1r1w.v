// ============================================================================
// cvh_ram_1r1w.v
// Two-port RAM wrapper, one read and one write
// ============================================================================
module cvh_ram_1r1w #(
    parameter WIDTH = 64,
    parameter DEPTH = 64
) (
    input  wire                     clk,
    input  wire                     wen,
    input  wire [$clog2(DEPTH)-1:0] waddr,
    input  wire [        WIDTH-1:0] wdata,
    input  wire                     ren,
    input  wire [$clog2(DEPTH)-1:0] raddr,
    output wire [        WIDTH-1:0] rdata
);

`ifdef CVH_ASAP7

  // --------------------------------------------------------------------------
  // ASAP7 fakeregfile tiling
  // --------------------------------------------------------------------------
  localparam MACRO_DEPTH = (DEPTH <= 32) ? 32 : (DEPTH <= 64) ? 64 : 128;
  localparam MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam MACRO_WIDTH = (MACRO_DEPTH == 32) ? 46 : 64;
  localparam BANKS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam BANK_W = (BANKS > 1) ? $clog2(BANKS) : 1;
  localparam COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam PADDED_W = COLUMNS * MACRO_WIDTH;
  localparam FULL_ADDR_W = BANK_W + MACRO_ADDR_W;
  localparam ADDR_W = $clog2(DEPTH);

  wire [   FULL_ADDR_W-1:0] waddr_full;
  wire [   FULL_ADDR_W-1:0] raddr_full;
  wire [      PADDED_W-1:0] wdata_padded;
  wire [        BANK_W-1:0] wbank = waddr_full[FULL_ADDR_W-1:MACRO_ADDR_W];
  wire [        BANK_W-1:0] rbank = raddr_full[FULL_ADDR_W-1:MACRO_ADDR_W];
  wire [PADDED_W*BANKS-1:0] bank_rdata;
  reg  [        BANK_W-1:0] rd_bank_reg;

  // Zero padding
  generate
    if (FULL_ADDR_W > ADDR_W) begin : g_addr_pad
      assign waddr_full = {{(FULL_ADDR_W - ADDR_W) {1'b0}}, waddr};
      assign raddr_full = {{(FULL_ADDR_W - ADDR_W) {1'b0}}, raddr};
    end else begin : g_addr
      assign waddr_full = waddr;
      assign raddr_full = raddr;
    end

    if (PADDED_W > WIDTH) begin : g_data_pad
      assign wdata_padded = {{(PADDED_W - WIDTH) {1'b0}}, wdata};
    end else begin : g_data
      assign wdata_padded = wdata;
    end
  endgenerate

  // Read bank select
  always @(posedge clk) begin
    if (ren) begin
      rd_bank_reg <= rbank;
    end
  end

  // The macros do not hold their output after a write or an idle cycle as the
  // model does, so rdata must be used in the cycle after the read.
  assign rdata = bank_rdata[rd_bank_reg*PADDED_W+:WIDTH];

  // Macro array
  genvar b, c;
  generate
    for (b = 0; b < BANKS; b = b + 1) begin : g_bank
      wire bank_wen = wen && (wbank == b);
      wire bank_ren = ren && (rbank == b);

      for (c = 0; c < COLUMNS; c = c + 1) begin : g_column
        localparam LSB = b * PADDED_W + c * MACRO_WIDTH;
        localparam CELL_LSB = c * MACRO_WIDTH;

        if (MACRO_DEPTH == 32) begin : g_32x46
          fakeregfile_32x46 u_macro (
              .rclk     (clk),
              .wclk     (clk),
              .wen_in   (bank_wen),
              .waddr_in (waddr_full[MACRO_ADDR_W-1:0]),
              .wdata_in (wdata_padded[CELL_LSB+:46]),
              .wmask_in ({46{1'b1}}),
              .ren_in   (bank_ren),
              .raddr_in (raddr_full[MACRO_ADDR_W-1:0]),
              .rdata_out(bank_rdata[LSB+:46])
          );
        end else if (MACRO_DEPTH == 64) begin : g_64x64
          fakeregfile_64x64 u_macro (
              .rclk     (clk),
              .wclk     (clk),
              .wen_in   (bank_wen),
              .waddr_in (waddr_full[MACRO_ADDR_W-1:0]),
              .wdata_in (wdata_padded[CELL_LSB+:64]),
              .wmask_in ({64{1'b1}}),
              .ren_in   (bank_ren),
              .raddr_in (raddr_full[MACRO_ADDR_W-1:0]),
              .rdata_out(bank_rdata[LSB+:64])
          );
        end else begin : g_128x64
          fakeregfile_128x64 u_macro (
              .rclk     (clk),
              .wclk     (clk),
              .wen_in   (bank_wen),
              .waddr_in (waddr_full[MACRO_ADDR_W-1:0]),
              .wdata_in (wdata_padded[CELL_LSB+:64]),
              .wmask_in ({64{1'b1}}),
              .ren_in   (bank_ren),
              .raddr_in (raddr_full[MACRO_ADDR_W-1:0]),
              .rdata_out(bank_rdata[LSB+:64])
          );
        end
      end
    end
  endgenerate

`else

  reg [WIDTH-1:0] store     [0:DEPTH-1];
  reg [WIDTH-1:0] rdata_reg;

  always @(posedge clk) begin
    if (wen) begin
      store[waddr] <= wdata;
    end
  end

  // Same-row read and write at one edge returns the old row
  always @(posedge clk) begin
    if (ren) begin
      rdata_reg <= store[raddr];
    end
  end

  assign rdata = rdata_reg;

`endif

endmodule
