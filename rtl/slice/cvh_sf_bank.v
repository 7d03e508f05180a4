// ============================================================================
// cvh_sf_bank.v
// Snoop-filter bank with write queue and read bypass
// ============================================================================

module cvh_sf_bank #(
    parameter ROWS  = 2048,
    parameter WIDTH = 876,
    parameter DEPTH = 4
) (
    input wire clk,
    input wire rst_n,

    // Initialization
    input wire                    init_active,
    input wire [$clog2(ROWS)-1:0] init_row,
    input wire [       WIDTH-1:0] init_data,

    // Lookup read
    input  wire                    rd_en,
    input  wire [$clog2(ROWS)-1:0] rd_row,
    output wire [       WIDTH-1:0] rd_data,
    output reg                     byp_hit,
    output reg  [       WIDTH-1:0] byp_data,

    // Write queue
    input  wire                       push,
    input  wire [   $clog2(ROWS)-1:0] push_row,
    input  wire [          WIDTH-1:0] push_data,
    output wire                       drain,
    output wire [$clog2(DEPTH+1)-1:0] count
);

  localparam ROW_W = $clog2(ROWS);
  localparam CNT_W = $clog2(DEPTH + 1);

  // ==========================================================================
  // Queue storage
  // ==========================================================================

  // Slot 0 is the oldest write. Drains shift the slots down.
  reg  [CNT_W-1:0] count_reg;
  reg  [ROW_W-1:0] slot_row_reg [0:DEPTH-1];
  reg  [WIDTH-1:0] slot_data_reg[0:DEPTH-1];
  wire [DEPTH-1:0] slot_valid;

  genvar k;
  generate
    for (k = 0; k < DEPTH; k = k + 1) begin : g_valid
      localparam [CNT_W-1:0] SLOT = k;
      assign slot_valid[k] = (count_reg > SLOT);
    end
  endgenerate

  // Reads have priority, so a write drains only in a cycle without a read
  assign drain = !init_active && !rd_en && slot_valid[0];

  wire [CNT_W-1:0] tail = drain ? count_reg - 1'b1 : count_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      count_reg <= {CNT_W{1'b0}};
    end else begin
      count_reg <= tail + {{(CNT_W - 1) {1'b0}}, push};
    end
  end

  integer i;
  always @(posedge clk) begin
    for (i = 0; i < DEPTH; i = i + 1) begin
      if (push && tail == i[CNT_W-1:0]) begin
        slot_row_reg[i]  <= push_row;
        slot_data_reg[i] <= push_data;
      end else if (drain && i < DEPTH - 1) begin
        slot_row_reg[i]  <= slot_row_reg[i+1];
        slot_data_reg[i] <= slot_data_reg[i+1];
      end
    end
  end

  assign count = count_reg;

  // ==========================================================================
  // Read bypass
  // ==========================================================================

  // Later slots are newer and win
  integer j;
  always @* begin
    byp_hit  = 1'b0;
    byp_data = slot_data_reg[0];
    for (j = 0; j < DEPTH; j = j + 1) begin
      if (slot_valid[j] && slot_row_reg[j] == rd_row) begin
        byp_hit  = 1'b1;
        byp_data = slot_data_reg[j];
      end
    end
  end

  // ==========================================================================
  // RAM port
  // ==========================================================================

  wire             ram_en = init_active || rd_en || drain;
  wire             ram_we = init_active || drain;
  wire [ROW_W-1:0] ram_addr = init_active ? init_row : rd_en ? rd_row : slot_row_reg[0];
  wire [WIDTH-1:0] ram_wdata = init_active ? init_data : slot_data_reg[0];

  cvh_ram_1rw #(
      .WIDTH(WIDTH),
      .DEPTH(ROWS)
  ) u_ram (
      .clk  (clk),
      .en   (ram_en),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(ram_wdata),
      .rdata(rd_data)
  );

endmodule
