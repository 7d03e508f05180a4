// ============================================================================
// cvh_sf_scrub.v
// Snoop-filter scrub read timer and set counter
// ============================================================================
`include "cvh_regs.vh"

module cvh_sf_scrub #(
    parameter SF_SETS = 8192
) (
    input wire clk,
    input wire rst_n,
    input wire init_done,

    // Controls
    input wire                              enable,
    input wire [`CVH_SCRUB_RATE_RATE_W-1:0] rate,

    // Scrub read offered to P0
    output wire                       valid,
    output wire [$clog2(SF_SETS)-1:0] set,
    input  wire                       take,

    // Set whose failure the recovery sequencer could not record
    input wire                       again,
    input wire [$clog2(SF_SETS)-1:0] again_set
);

  localparam SET_W = $clog2(SF_SETS);
  localparam RATE_W = `CVH_SCRUB_RATE_RATE_W;

  reg  [RATE_W-1:0] timer_reg;
  reg               pending_reg;
  reg  [ SET_W-1:0] set_reg;

  wire              running = init_done && enable && (rate != {RATE_W{1'b0}});

  // One read is due every RATE cycles. A read still waiting for a free P0
  // slot absorbs the next one, so reads are never queued up.
  wire [  RATE_W:0] timer_next = {1'b0, timer_reg} + {{RATE_W{1'b0}}, 1'b1};
  wire              due = timer_next >= {1'b0, rate};

  always @(posedge clk) begin
    if (!rst_n) begin
      timer_reg   <= {RATE_W{1'b0}};
      pending_reg <= 1'b0;
    end else if (!running) begin
      timer_reg   <= {RATE_W{1'b0}};
      pending_reg <= 1'b0;
    end else begin
      timer_reg   <= due ? {RATE_W{1'b0}} : timer_next[RATE_W-1:0];
      pending_reg <= due || (pending_reg && !take);
    end
  end

  // Sets in ascending order, wrapping after the last. The counter steps back
  // to a set that failed while both recovery slots were full, so that set is
  // read again at the next scrub read rather than a full round later.
  always @(posedge clk) begin
    if (!rst_n) begin
      set_reg <= {SET_W{1'b0}};
    end else if (again) begin
      set_reg <= again_set;
    end else if (take) begin
      set_reg <= set_reg + 1'b1;
    end
  end

  assign valid = pending_reg;
  assign set   = set_reg;

endmodule
