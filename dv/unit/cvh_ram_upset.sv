// ============================================================================
// cvh_ram_upset.sv
// Bit upsets in single-port RAM contents
// ============================================================================

// Bound into every cvh_ram_1rw. The testbench owns the request signals, and
// each bank applies the same upset to its own row, so one request touches
// the same row index in all four banks of the snoop filter.
module cvh_ram_upset #(
    parameter WIDTH = 64,
    parameter DEPTH = 64
) (
    input logic clk
);

  always @(posedge clk) begin
    if (tb_sf.upset_valid) begin
      if (tb_sf.upset_row < DEPTH) begin
        cvh_ram_1rw.store[tb_sf.upset_row][tb_sf.upset_bit%WIDTH] <=
            ~cvh_ram_1rw.store[tb_sf.upset_row][tb_sf.upset_bit%WIDTH];
      end
    end
  end

endmodule

bind cvh_ram_1rw cvh_ram_upset #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_upset (.clk(clk));
