// ============================================================================
// cvh_ram_1rw.v
// Single-port RAM wrapper
// ============================================================================
module cvh_ram_1rw #(
    parameter WIDTH = 64,
    parameter DEPTH = 64
) (
    input  wire                     clk,
    input  wire                     en,
    input  wire                     we,
    input  wire [$clog2(DEPTH)-1:0] addr,
    input  wire [        WIDTH-1:0] wdata,
    output wire [        WIDTH-1:0] rdata
);

`ifdef CVH_ASAP7

  // --------------------------------------------------------------------------
  // ASAP7 fakeram7 tiling
  // --------------------------------------------------------------------------
  // Depths up to 1024 rows are banked from 256-row macros because the next
  // macro depth is 2048, which would leave most of the array unused.
  localparam MACRO_DEPTH = (DEPTH <= 64) ? 64 : (DEPTH <= 128) ? 128 : (DEPTH <= 1024) ? 256 : 2048;
  localparam MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam MACRO_WIDTH = (MACRO_DEPTH == 128) ? 64 : (MACRO_DEPTH == 2048) ? 39 : 256;
  localparam BANKS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam BANK_W = (BANKS > 1) ? $clog2(BANKS) : 1;
  localparam COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam TAIL = WIDTH - (COLUMNS - 1) * MACRO_WIDTH;

  // The last column takes the narrowest macro of the same depth that holds it
  localparam TAIL_WIDTH =
      (MACRO_DEPTH == 64 && TAIL <= 21) ? 21 :
      (MACRO_DEPTH == 64 && TAIL <= 25) ? 25 :
      (MACRO_DEPTH == 64 && TAIL <= 28) ? 28 :
      (MACRO_DEPTH == 256 && TAIL <= 32) ? 32 :
      (MACRO_DEPTH == 256 && TAIL <= 34) ? 34 :
      MACRO_WIDTH;
  localparam PADDED_W = (COLUMNS - 1) * MACRO_WIDTH + TAIL_WIDTH;
  localparam FULL_ADDR_W = BANK_W + MACRO_ADDR_W;
  localparam ADDR_W = $clog2(DEPTH);

  wire [   FULL_ADDR_W-1:0] addr_full;
  wire [      PADDED_W-1:0] wdata_padded;
  wire [  MACRO_ADDR_W-1:0] macro_addr = addr_full[MACRO_ADDR_W-1:0];
  wire [        BANK_W-1:0] bank = addr_full[FULL_ADDR_W-1:MACRO_ADDR_W];
  wire [PADDED_W*BANKS-1:0] bank_rdata;
  reg  [        BANK_W-1:0] rd_bank_reg;

  // Zero padding
  generate
    if (FULL_ADDR_W > ADDR_W) begin : g_addr_pad
      assign addr_full = {{(FULL_ADDR_W - ADDR_W) {1'b0}}, addr};
    end else begin : g_addr
      assign addr_full = addr;
    end

    if (PADDED_W > WIDTH) begin : g_data_pad
      assign wdata_padded = {{(PADDED_W - WIDTH) {1'b0}}, wdata};
    end else begin : g_data
      assign wdata_padded = wdata;
    end
  endgenerate

  // Read bank select
  always @(posedge clk) begin
    if (en && !we) begin
      rd_bank_reg <= bank;
    end
  end

  // The macros do not hold their output after a write or an idle cycle as the
  // model does, so rdata must be used in the cycle after the read.
  assign rdata = bank_rdata[rd_bank_reg*PADDED_W+:WIDTH];

  // Macro array
  genvar b, c;
  generate
    for (b = 0; b < BANKS; b = b + 1) begin : g_bank
      wire bank_en = en && (bank == b);

      for (c = 0; c < COLUMNS; c = c + 1) begin : g_column
        localparam LSB = b * PADDED_W + c * MACRO_WIDTH;
        localparam CELL_WIDTH = (c == COLUMNS - 1) ? TAIL_WIDTH : MACRO_WIDTH;
        localparam CELL_LSB = c * MACRO_WIDTH;

        if (MACRO_DEPTH == 64 && CELL_WIDTH == 21) begin : g_64x21
          fakeram7_64x21 u_macro (
              .clk    (clk),
              .ce_in  (bank_en),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (wdata_padded[CELL_LSB+:21]),
              .rd_out (bank_rdata[LSB+:21])
          );
        end else if (MACRO_DEPTH == 64 && CELL_WIDTH == 25) begin : g_64x25
          fakeram7_64x25 u_macro (
              .clk    (clk),
              .ce_in  (bank_en),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (wdata_padded[CELL_LSB+:25]),
              .rd_out (bank_rdata[LSB+:25])
          );
        end else if (MACRO_DEPTH == 64 && CELL_WIDTH == 28) begin : g_64x28
          fakeram7_64x28 u_macro (
              .clk    (clk),
              .ce_in  (bank_en),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (wdata_padded[CELL_LSB+:28]),
              .rd_out (bank_rdata[LSB+:28])
          );
        end else if (MACRO_DEPTH == 64) begin : g_64x256
          fakeram7_64x256 u_macro (
              .clk    (clk),
              .ce_in  (bank_en),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (wdata_padded[CELL_LSB+:256]),
              .rd_out (bank_rdata[LSB+:256])
          );
        end else if (MACRO_DEPTH == 128) begin : g_128x64
          fakeram7_128x64 u_macro (
              .clk    (clk),
              .ce_in  (bank_en),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (wdata_padded[CELL_LSB+:64]),
              .rd_out (bank_rdata[LSB+:64])
          );
        end else if (MACRO_DEPTH == 256 && CELL_WIDTH == 32) begin : g_256x32
          fakeram7_256x32 u_macro (
              .clk    (clk),
              .ce_in  (bank_en),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (wdata_padded[CELL_LSB+:32]),
              .rd_out (bank_rdata[LSB+:32])
          );
        end else if (MACRO_DEPTH == 256 && CELL_WIDTH == 34) begin : g_256x34
          fakeram7_256x34 u_macro (
              .clk    (clk),
              .ce_in  (bank_en),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (wdata_padded[CELL_LSB+:34]),
              .rd_out (bank_rdata[LSB+:34])
          );
        end else if (MACRO_DEPTH == 256) begin : g_256x256
          fakeram7_256x256 u_macro (
              .clk    (clk),
              .ce_in  (bank_en),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (wdata_padded[CELL_LSB+:256]),
              .rd_out (bank_rdata[LSB+:256])
          );
        end else begin : g_2048x39
          fakeram7_2048x39 u_macro (
              .clk    (clk),
              .ce_in  (bank_en),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (wdata_padded[CELL_LSB+:39]),
              .rd_out (bank_rdata[LSB+:39])
          );
        end
      end
    end
  endgenerate

`else

  reg [WIDTH-1:0] store     [0:DEPTH-1];
  reg [WIDTH-1:0] rdata_reg;

  always @(posedge clk) begin
    if (en) begin
      if (we) begin
        store[addr] <= wdata;
      end else begin
        rdata_reg <= store[addr];
      end
    end
  end

  assign rdata = rdata_reg;

`endif

endmodule
