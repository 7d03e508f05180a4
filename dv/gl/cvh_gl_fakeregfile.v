// ============================================================================
// cvh_gl_fakeregfile.v
// Port model of the ASAP7 fakeregfile macros
// ============================================================================
module cvh_gl_fakeregfile #(
    parameter DEPTH  = 64,
    parameter WIDTH  = 64,
    parameter ADDR_W = 6
) (
    input  wire              rclk,
    input  wire              wclk,
    input  wire              wen_in,
    input  wire [ADDR_W-1:0] waddr_in,
    input  wire [ WIDTH-1:0] wdata_in,
    input  wire [ WIDTH-1:0] wmask_in,
    input  wire              ren_in,
    input  wire [ADDR_W-1:0] raddr_in,
    output wire [ WIDTH-1:0] rdata_out
);

  reg [WIDTH-1:0] store     [0:DEPTH-1];
  reg [WIDTH-1:0] rdata_reg;

  // Write with bit mask
  always @(posedge wclk) begin
    if (wen_in) begin
      store[waddr_in] <= (wdata_in & wmask_in) | (store[waddr_in] & ~wmask_in);
    end
  end

  // A read and a write of one row at the same edge return the old row, as
  // the RTL model does. The output is unknown after a cycle without a read.
  always @(posedge rclk) begin
    if (ren_in) begin
      rdata_reg <= store[raddr_in];
    end else begin
      rdata_reg <= {WIDTH{1'bx}};
    end
  end

  assign rdata_out = rdata_reg;

endmodule
