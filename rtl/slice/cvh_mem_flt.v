// ============================================================================
// cvh_mem_flt.v
// Failed-line table and sticky poison flag
// ============================================================================
`include "cvh_defs.vh"

module cvh_mem_flt #(
    parameter LINES = 8
) (
    input wire clk,
    input wire rst_n,

    // Read check
    input  wire [`CVH_LA_W-1:0] look_la,
    output wire                 look_hit,

    // Write outcome; a failure enters the line, an OKAY write removes it
    input  wire                 update_valid,
    input  wire                 update_fail,
    input  wire [`CVH_LA_W-1:0] update_la,
    output wire                 update_present,
    output wire                 update_full,

    // Status
    output wire       poison_all,
    output wire [3:0] used
);

  localparam [LINES-1:0] ONE = {{(LINES - 1) {1'b0}}, 1'b1};

  reg [        LINES-1:0] valid_reg;
  reg [LINES*`CVH_LA_W-1:0] la_reg;
  reg                     poison_all_reg;
  reg [              3:0] used_reg;

  // --------------------------------------------------------------------------
  // Compares
  // --------------------------------------------------------------------------
  reg [LINES-1:0] look_match;
  reg [LINES-1:0] update_match;

  always @* begin : b_match
    integer i;
    for (i = 0; i < LINES; i = i + 1) begin
      look_match[i]   = valid_reg[i] && (la_reg[i*`CVH_LA_W+:`CVH_LA_W] == look_la);
      update_match[i] = valid_reg[i] && (la_reg[i*`CVH_LA_W+:`CVH_LA_W] == update_la);
    end
  end

  wire [LINES-1:0] free_vec = ~valid_reg;
  wire [LINES-1:0] free_first = free_vec & (~free_vec + ONE);

  assign look_hit       = |look_match;
  assign update_present = |update_match;
  assign update_full    = &valid_reg;

  // --------------------------------------------------------------------------
  // Update
  // --------------------------------------------------------------------------
  wire             insert = update_valid && update_fail && !update_present && !update_full;
  wire             overflow = update_valid && update_fail && !update_present && update_full;
  wire             remove = update_valid && !update_fail && update_present;
  wire [LINES-1:0] insert_mask = insert ? free_first : {LINES{1'b0}};
  wire [LINES-1:0] remove_mask = remove ? update_match : {LINES{1'b0}};
  wire [LINES-1:0] valid_next = (valid_reg | insert_mask) & ~remove_mask;

  reg  [      3:0] used_next;

  always @* begin : b_used
    integer i;
    used_next = 4'd0;
    for (i = 0; i < LINES; i = i + 1) begin
      used_next = used_next + {3'd0, valid_next[i]};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg      <= {LINES{1'b0}};
      poison_all_reg <= 1'b0;
      used_reg       <= 4'd0;
    end else begin
      valid_reg      <= valid_next;
      poison_all_reg <= poison_all_reg || overflow;
      used_reg       <= used_next;
    end
  end

  always @(posedge clk) begin : b_lines
    integer i;
    for (i = 0; i < LINES; i = i + 1) begin
      if (insert_mask[i]) begin
        la_reg[i*`CVH_LA_W+:`CVH_LA_W] <= update_la;
      end
    end
  end

  assign poison_all = poison_all_reg;
  assign used       = used_reg;

endmodule
