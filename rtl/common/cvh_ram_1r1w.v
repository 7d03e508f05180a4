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

endmodule
