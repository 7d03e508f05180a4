// ============================================================================
// cvh_sf_store.v
// Snoop-filter banks and their shared write queue
// ============================================================================
`include "cvh_defs.vh"

module cvh_sf_store #(
    parameter SF_SETS = 8192
) (
    input wire clk,
    input wire rst_n,

    // Initialization
    input wire                                                 init_active,
    input wire [`CVH_SF_ROW_ADDR_W(SF_SETS/`CVH_SF_BANKS)-1:0] init_row,

    // Row read in P1, returned in P2
    input  wire                              rd_valid,
    input  wire [       $clog2(SF_SETS)-1:0] rd_set,
    output wire [`CVH_SF_ROW_W(SF_SETS)-1:0] rd_data,

    // Row written by P4
    input wire                              wr_valid,
    input wire [       $clog2(SF_SETS)-1:0] wr_set,
    input wire [`CVH_SF_ROW_W(SF_SETS)-1:0] wr_data,

    // Queued rows per bank
    output wire [`CVH_SF_BANKS*$clog2(`CVH_SF_SLOTS+1)-1:0] queue_count
);

  // ==========================================================================
  // Sizes
  // ==========================================================================

  localparam SET_W = $clog2(SF_SETS);
  localparam BANKS = `CVH_SF_BANKS;
  localparam BANK_W = 2;
  localparam ROWS = SF_SETS / BANKS;
  localparam ROW_W = `CVH_SF_ROW_ADDR_W(ROWS);
  localparam CODE_ROW_W = `CVH_SF_ROW_W(SF_SETS);
  localparam SLOTS = `CVH_SF_SLOTS;
  localparam SLOT_W = $clog2(SLOTS);

  wire [BANK_W-1:0] rd_bank = rd_set[BANK_W-1:0];
  wire [BANK_W-1:0] wr_bank = wr_set[BANK_W-1:0];
  wire [ ROW_W-1:0] rd_row;
  wire [ ROW_W-1:0] wr_row;

  // At 4 sets the set index is the bank alone, and every set is row 0
  generate
    if (SET_W > BANK_W) begin : g_row
      assign rd_row = rd_set[SET_W-1:BANK_W];
      assign wr_row = wr_set[SET_W-1:BANK_W];
    end else begin : g_one_row
      assign rd_row = {ROW_W{1'b0}};
      assign wr_row = {ROW_W{1'b0}};
    end
  endgenerate

  // ==========================================================================
  // Write queue
  // ==========================================================================

  wire [           BANKS-1:0] bank_read;
  wire [           BANKS-1:0] wq_drain;
  wire [     BANKS*ROW_W-1:0] wq_drain_row;
  wire [BANKS*CODE_ROW_W-1:0] wq_drain_data;
  wire                        wq_match_hit;
  wire [          SLOT_W-1:0] wq_match_slot;
  wire [      CODE_ROW_W-1:0] wq_read_data;
  wire [BANKS*CODE_ROW_W-1:0] bank_rd_data;

  reg                         p2_byp_reg;
  reg  [          SLOT_W-1:0] p2_byp_slot_reg;
  reg  [          BANK_W-1:0] p2_bank_reg;

  cvh_sf_wqueue #(
      .BANKS(BANKS),
      .ROWS (ROWS),
      .WIDTH(CODE_ROW_W),
      .SLOTS(SLOTS)
  ) u_wqueue (
      .clk        (clk),
      .rst_n      (rst_n),
      .init_active(init_active),
      .bank_read  (bank_read),
      .push       (wr_valid),
      .push_bank  (wr_bank),
      .push_row   (wr_row),
      .push_data  (wr_data),
      .match_bank (rd_bank),
      .match_row  (rd_row),
      .match_hit  (wq_match_hit),
      .match_slot (wq_match_slot),
      .read_slot  (p2_byp_slot_reg),
      .read_data  (wq_read_data),
      .drain      (wq_drain),
      .drain_row  (wq_drain_row),
      .drain_data (wq_drain_data),
      .count      (queue_count)
  );

  // ==========================================================================
  // Banks
  // ==========================================================================

  genvar k;
  generate
    for (k = 0; k < BANKS; k = k + 1) begin : g_bank
      localparam [BANK_W-1:0] BANK = k;

      assign bank_read[k] = rd_valid && rd_bank == BANK;

      cvh_sf_bank #(
          .ROWS (ROWS),
          .WIDTH(CODE_ROW_W)
      ) u_bank (
          .clk        (clk),
          .init_active(init_active),
          .init_row   (init_row),
          .rd_en      (bank_read[k]),
          .rd_row     (rd_row),
          .rd_data    (bank_rd_data[k*CODE_ROW_W+:CODE_ROW_W]),
          .wr_en      (wq_drain[k]),
          .wr_row     (wq_drain_row[k*ROW_W+:ROW_W]),
          .wr_data    (wq_drain_data[k*CODE_ROW_W+:CODE_ROW_W])
      );
    end
  endgenerate

  // ==========================================================================
  // P2: RAM output or queued row
  // ==========================================================================

  // Only the matching slot is carried to P2. That slot cannot drain in the P1
  // cycle, because its bank is being read, so it is neither refilled nor
  // loaded with the push data before P2 has used it. The bank is registered
  // here as well as in the pipeline, so that the select of the row
  // multiplexer stays inside this unit.
  always @(posedge clk) begin
    p2_byp_reg      <= wq_match_hit;
    p2_byp_slot_reg <= wq_match_slot;
    p2_bank_reg     <= rd_bank;
  end

  reg [CODE_ROW_W-1:0] p2_ram_row;
  always @* begin
    case (p2_bank_reg)
      2'd0:    p2_ram_row = bank_rd_data[0*CODE_ROW_W+:CODE_ROW_W];
      2'd1:    p2_ram_row = bank_rd_data[1*CODE_ROW_W+:CODE_ROW_W];
      2'd2:    p2_ram_row = bank_rd_data[2*CODE_ROW_W+:CODE_ROW_W];
      default: p2_ram_row = bank_rd_data[3*CODE_ROW_W+:CODE_ROW_W];
    endcase
  end

  assign rd_data = p2_byp_reg ? wq_read_data : p2_ram_row;

endmodule
