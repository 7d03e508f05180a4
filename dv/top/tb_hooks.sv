// ============================================================================
// tb_hooks.sv
// Testbench hooks into snoop-filter RAMs and set recovery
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

// Reports each release of a recovered set with its time, and each failing
// set the sequencer could not record
module tb_recover_watch (
    input logic        clk,
    input logic        rst_n,
    input logic        time_valid,
    input logic [15:0] time_cycles,
    input logic        det_drop
);

  import "DPI-C" function void tb_recover_released(input string path, input int cycles);
  import "DPI-C" function void tb_recover_dropped(input string path);

  always @(posedge clk) begin
    if (rst_n && time_valid) tb_recover_released($sformatf("%m"), int'(time_cycles));
    if (rst_n && det_drop) tb_recover_dropped($sformatf("%m"));
  end

endmodule

bind cvh_recover tb_recover_watch u_tb_watch (
    .clk        (clk),
    .rst_n      (rst_n),
    .time_valid (time_valid),
    .time_cycles(time_cycles),
    .det_drop   (det_drop)
);
