// ============================================================================
// tb_hooks.sv
// Testbench upsets of snoop-filter RAM rows
// ============================================================================

// Flips bits of a snoop-filter row when the testbench asks for it
module tb_sf_upset #(
    parameter WIDTH = 64,
    parameter DEPTH = 64
) (
    input logic clk
);

  import "DPI-C" function int tb_upset_register(input string path);
  import "DPI-C" function int tb_upset_poll(
    input int id,
    output int row,
    output int first,
    output int count
  );

  int id;

  initial id = tb_upset_register($sformatf("%m"));

  always @(posedge clk) begin
    int row;
    int first;
    int count;
    if (tb_upset_poll(id, row, first, count) != 0) begin
      for (int i = 0; i < count; i++) begin
        if (row < DEPTH && first + i < WIDTH) begin
          cvh_ram_1rw.store[row][first+i] <= ~cvh_ram_1rw.store[row][first+i];
        end
      end
    end
  end

endmodule

bind cvh_ram_1rw tb_sf_upset #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_tb_upset (.clk(clk));
