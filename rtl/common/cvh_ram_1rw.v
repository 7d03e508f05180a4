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

endmodule
