// ============================================================================
// cvh_fifo.v
// Synchronous flop-based FIFO
// ============================================================================
module cvh_fifo #(
    parameter WIDTH = 8,
    parameter DEPTH = 4
) (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire                       push,
    input  wire [          WIDTH-1:0] push_data,
    output wire                       full,
    input  wire                       pop,
    output wire [          WIDTH-1:0] pop_data,
    output wire                       empty,
    output wire [$clog2(DEPTH+1)-1:0] count
);

  localparam CNT_W = $clog2(DEPTH + 1);
  localparam PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam integer LAST = DEPTH - 1;

  reg  [WIDTH-1:0] store                       [0:DEPTH-1];
  reg  [PTR_W-1:0] wr_ptr_reg;
  reg  [PTR_W-1:0] rd_ptr_reg;
  reg  [CNT_W-1:0] count_reg;

  wire             push_accept = push && !full;
  wire             pop_accept = pop && !empty;

  assign full     = (count_reg == DEPTH[CNT_W-1:0]);
  assign empty    = (count_reg == {CNT_W{1'b0}});
  assign count    = count_reg;
  assign pop_data = store[rd_ptr_reg];

  // Storage
  always @(posedge clk) begin
    if (push_accept) begin
      store[wr_ptr_reg] <= push_data;
    end
  end

  // Pointers and occupancy
  always @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr_reg <= {PTR_W{1'b0}};
      rd_ptr_reg <= {PTR_W{1'b0}};
      count_reg  <= {CNT_W{1'b0}};
    end else begin
      if (push_accept) begin
        wr_ptr_reg <= (wr_ptr_reg == LAST[PTR_W-1:0]) ? {PTR_W{1'b0}} : wr_ptr_reg + 1'b1;
      end
      if (pop_accept) begin
        rd_ptr_reg <= (rd_ptr_reg == LAST[PTR_W-1:0]) ? {PTR_W{1'b0}} : rd_ptr_reg + 1'b1;
      end
      if (push_accept && !pop_accept) begin
        count_reg <= count_reg + 1'b1;
      end else if (pop_accept && !push_accept) begin
        count_reg <= count_reg - 1'b1;
      end
    end
  end

endmodule
