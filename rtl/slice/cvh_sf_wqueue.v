// ============================================================================
// cvh_sf_wqueue.v
// Shared row write queue of the snoop-filter banks
// ============================================================================
`include "cvh_defs.vh"

module cvh_sf_wqueue #(
    parameter BANKS = 4,
    parameter ROWS  = 2048,
    parameter WIDTH = 876,
    parameter SLOTS = 3
) (
    input wire clk,
    input wire rst_n,

    // Bank port use this cycle
    input wire             init_active,
    input wire [BANKS-1:0] bank_read,

    // Row written by P4
    input wire                                push,
    input wire [           $clog2(BANKS)-1:0] push_bank,
    input wire [`CVH_SF_ROW_ADDR_W(ROWS)-1:0] push_row,
    input wire [                   WIDTH-1:0] push_data,

    // Match of the row read in P1
    input  wire [           $clog2(BANKS)-1:0] match_bank,
    input  wire [`CVH_SF_ROW_ADDR_W(ROWS)-1:0] match_row,
    output reg                                 match_hit,
    output reg  [           $clog2(SLOTS)-1:0] match_slot,

    // Slot read in P2
    input  wire [$clog2(SLOTS)-1:0] read_slot,
    output reg  [        WIDTH-1:0] read_data,

    // Writes to the banks, data zero while a bank does not drain
    output reg  [                         BANKS-1:0] drain,
    output wire [BANKS*`CVH_SF_ROW_ADDR_W(ROWS)-1:0] drain_row,
    output wire [                   BANKS*WIDTH-1:0] drain_data,

    // Queued rows per bank
    output reg [BANKS*$clog2(SLOTS+1)-1:0] count
);

  localparam BANK_W = $clog2(BANKS);
  localparam ROWS_W = `CVH_SF_ROW_ADDR_W(ROWS);
  localparam SLOT_W = $clog2(SLOTS);
  localparam CNT_W = $clog2(SLOTS + 1);

  // ==========================================================================
  // Slots
  // ==========================================================================

  // Slots do not move. older_reg[i][j] is set when slot i was pushed before
  // slot j, and it is read only while both are valid.
  reg     [ SLOTS-1:0] valid_reg;
  reg     [ SLOTS-1:0] older_reg [0:SLOTS-1];
  reg     [BANK_W-1:0] bank_reg  [0:SLOTS-1];
  reg     [ROWS_W-1:0] row_reg   [0:SLOTS-1];
  reg     [ WIDTH-1:0] data_reg  [0:SLOTS-1];

  // ==========================================================================
  // Drain
  // ==========================================================================

  // A bank writes its oldest slot in a cycle in which it is not read
  reg     [ SLOTS-1:0] head      [0:BANKS-1];
  reg     [ SLOTS-1:0] drained;
  integer              hb;
  integer              hi;
  integer              hj;
  always @* begin
    drained = {SLOTS{1'b0}};
    for (hb = 0; hb < BANKS; hb = hb + 1) begin
      head[hb] = {SLOTS{1'b0}};
      for (hi = 0; hi < SLOTS; hi = hi + 1) begin
        head[hb][hi] = valid_reg[hi] && bank_reg[hi] == hb[BANK_W-1:0];
        for (hj = 0; hj < SLOTS; hj = hj + 1) begin
          if (hj != hi && valid_reg[hj] && bank_reg[hj] == hb[BANK_W-1:0] && older_reg[hj][hi]) begin
            head[hb][hi] = 1'b0;
          end
        end
      end
      drain[hb] = !init_active && !bank_read[hb] && |head[hb];
      if (drain[hb]) begin
        drained = drained | head[hb];
      end
    end
  end

  genvar k;
  generate
    for (k = 0; k < BANKS; k = k + 1) begin : g_drain
      reg     [ROWS_W-1:0] row;
      reg     [ WIDTH-1:0] data;
      integer              s;
      always @* begin
        row  = {ROWS_W{1'b0}};
        data = {WIDTH{1'b0}};
        for (s = 0; s < SLOTS; s = s + 1) begin
          row  = row | ({ROWS_W{head[k][s]}} & row_reg[s]);
          data = data | ({WIDTH{drain[k] && head[k][s]}} & data_reg[s]);
        end
      end
      assign drain_row[k*ROWS_W+:ROWS_W] = row;
      assign drain_data[k*WIDTH+:WIDTH]  = data;
    end
  endgenerate

  // ==========================================================================
  // Push
  // ==========================================================================

  // Lowest slot that is free after this cycle's drains
  wire    [SLOTS-1:0] open = ~valid_reg | drained;
  reg     [SLOTS-1:0] fill;
  reg                 taken;
  integer             fi;
  always @* begin
    fill  = {SLOTS{1'b0}};
    taken = 1'b0;
    for (fi = 0; fi < SLOTS; fi = fi + 1) begin
      if (push && open[fi] && !taken) begin
        fill[fi] = 1'b1;
        taken    = 1'b1;
      end
    end
  end

  // Every open slot loads the push data, pushed or not. This keeps push off
  // the select of the data flops, which is the late input of the row
  // crossing. Only the slot in fill becomes valid, and no reader uses the
  // data of a slot that is not valid.
  wire [SLOTS-1:0] load = open;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= {SLOTS{1'b0}};
    end else begin
      valid_reg <= (valid_reg & ~drained) | fill;
    end
  end

  // A new slot is younger than every other
  integer wi;
  integer wj;
  always @(posedge clk) begin
    for (wi = 0; wi < SLOTS; wi = wi + 1) begin
      if (fill[wi]) begin
        bank_reg[wi]  <= push_bank;
        row_reg[wi]   <= push_row;
        older_reg[wi] <= {SLOTS{1'b0}};
      end
      for (wj = 0; wj < SLOTS; wj = wj + 1) begin
        if (fill[wj] && wj != wi) begin
          older_reg[wi][wj] <= 1'b1;
        end
      end
    end
  end

  integer di;
  always @(posedge clk) begin
    for (di = 0; di < SLOTS; di = di + 1) begin
      if (load[di]) begin
        data_reg[di] <= push_data;
      end
    end
  end

  // ==========================================================================
  // Bypass
  // ==========================================================================

  // The newest slot of the row wins
  reg     [SLOTS-1:0] same_row;
  reg     [SLOTS-1:0] newest;
  integer             mi;
  integer             mj;
  always @* begin
    for (mi = 0; mi < SLOTS; mi = mi + 1) begin
      same_row[mi] = valid_reg[mi] && bank_reg[mi] == match_bank && row_reg[mi] == match_row;
    end
    match_hit  = |same_row;
    match_slot = {SLOT_W{1'b0}};
    for (mi = 0; mi < SLOTS; mi = mi + 1) begin
      newest[mi] = same_row[mi];
      for (mj = 0; mj < SLOTS; mj = mj + 1) begin
        if (mj != mi && same_row[mj] && older_reg[mi][mj]) begin
          newest[mi] = 1'b0;
        end
      end
      if (newest[mi]) begin
        match_slot = match_slot | mi[SLOT_W-1:0];
      end
    end
  end

  integer ri;
  always @* begin
    read_data = data_reg[0];
    for (ri = 1; ri < SLOTS; ri = ri + 1) begin
      if (read_slot == ri[SLOT_W-1:0]) begin
        read_data = data_reg[ri];
      end
    end
  end

  // ==========================================================================
  // Occupancy
  // ==========================================================================

  integer cb;
  integer ci;
  always @* begin
    count = {(BANKS * CNT_W) {1'b0}};
    for (cb = 0; cb < BANKS; cb = cb + 1) begin
      for (ci = 0; ci < SLOTS; ci = ci + 1) begin
        count[cb*CNT_W+:CNT_W] = count[cb*CNT_W+:CNT_W]
            + {{(CNT_W - 1) {1'b0}}, valid_reg[ci] && bank_reg[ci] == cb[BANK_W-1:0]};
      end
    end
  end

endmodule
