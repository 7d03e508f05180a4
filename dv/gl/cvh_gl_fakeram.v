// ============================================================================
// cvh_gl_fakeram.v
// Port model of the ASAP7 fakeram7 macros
// ============================================================================
module cvh_gl_fakeram #(
    parameter DEPTH  = 256,
    parameter WIDTH  = 32,
    parameter ADDR_W = 8
) (
    input  wire              clk,
    input  wire              ce_in,
    input  wire              we_in,
    input  wire [ADDR_W-1:0] addr_in,
    input  wire [ WIDTH-1:0] wd_in,
    output wire [ WIDTH-1:0] rd_out
);

  reg [WIDTH-1:0] store     [0:DEPTH-1];
  reg [WIDTH-1:0] rdata_reg;

  // The output is unknown after a write or an idle cycle, so that a read
  // result used a cycle late is seen as X, or as a random value in a
  // two-state simulator.
  always @(posedge clk) begin
    if (ce_in && we_in) begin
      store[addr_in] <= wd_in;
    end
  end

  always @(posedge clk) begin
    if (ce_in && !we_in) begin
      rdata_reg <= store[addr_in];
    end else begin
      rdata_reg <= {WIDTH{1'bx}};
    end
  end

  assign rd_out = rdata_reg;

endmodule
