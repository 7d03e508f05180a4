// ============================================================================
// cvh_tracker_timer.v
// Tracker age watchdogs and timeout reports
// ============================================================================
`include "cvh_defs.vh"

module cvh_tracker_timer #(
    parameter TRACKERS       = 64,
    parameter TIMEOUT_CYCLES = 65536
) (
    input  wire                  clk,
    input  wire                  rst_n,
    input  wire                  alloc_valid,
    input  wire [`CVH_TRK_W-1:0] alloc_trk,
    input  wire [  TRACKERS-1:0] live,
    output wire                  timeout_valid,
    output wire [`CVH_TRK_W-1:0] timeout_trk
);

  localparam TRK_W = `CVH_TRK_W;
  localparam PICK_W = (TRACKERS > 1) ? $clog2(TRACKERS) : 1;

  // Ages count a tick of 256 cycles at the default limit, which keeps each
  // counter to 9 bits. A limit below 4096 cycles counts every cycle instead.
  // The report comes at most one tick after the age passes the limit.
  localparam TICK_LOG2 = (TIMEOUT_CYCLES >= 4096) ? 8 : 0;
  localparam LIMIT = TIMEOUT_CYCLES >> TICK_LOG2;
  localparam AGE_W = $clog2(LIMIT + 2);
  localparam PRE_W = (TICK_LOG2 > 0) ? TICK_LOG2 : 1;
  localparam integer EXPIRED_AT = LIMIT + 1;
  localparam [AGE_W-1:0] EXPIRED = EXPIRED_AT[AGE_W-1:0];

  // ==========================================================================
  // Prescaler
  // ==========================================================================

  reg  [PRE_W-1:0] prescale_reg;
  wire             tick = (TICK_LOG2 == 0) || (prescale_reg == {PRE_W{1'b1}});

  always @(posedge clk) begin
    if (!rst_n) begin
      prescale_reg <= {PRE_W{1'b0}};
    end else begin
      prescale_reg <= prescale_reg + 1'b1;
    end
  end

  // ==========================================================================
  // Ages
  // ==========================================================================

  reg     [TRACKERS*AGE_W-1:0] age_reg;
  reg     [      TRACKERS-1:0] late_reg;
  wire    [      TRACKERS-1:0] report_sel;
  wire                         report_now;
  wire    [        PICK_W-1:0] report_idx;
  reg     [TRACKERS*AGE_W-1:0] age_next;
  reg     [      TRACKERS-1:0] late_next;
  reg     [         AGE_W-1:0] age;
  integer                      t;

  always @* begin
    age_next  = age_reg;
    late_next = late_reg;
    for (t = 0; t < TRACKERS; t = t + 1) begin
      age = age_reg[t*AGE_W+:AGE_W];
      if (report_now && report_sel[t]) begin
        late_next[t] = 1'b0;
      end
      if (live[t] && tick && (age != EXPIRED)) begin
        age_next[t*AGE_W+:AGE_W] = age + 1'b1;
        if (age == EXPIRED - 1'b1) begin
          late_next[t] = 1'b1;
        end
      end
      if (alloc_valid && (alloc_trk == t[TRK_W-1:0])) begin
        age_next[t*AGE_W+:AGE_W] = {AGE_W{1'b0}};
        late_next[t]             = 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      age_reg  <= {(TRACKERS * AGE_W) {1'b0}};
      late_reg <= {TRACKERS{1'b0}};
    end else begin
      age_reg  <= age_next;
      late_reg <= late_next;
    end
  end

  // ==========================================================================
  // Report
  // ==========================================================================

  // An entry freed before its report is picked is not reported
  reg             report_valid_reg;
  reg [TRK_W-1:0] report_trk_reg;

  cvh_rr_arb #(
      .N(TRACKERS)
  ) u_report_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (late_reg & live),
      .advance    (report_now),
      .grant_valid(report_now),
      .grant      (report_sel),
      .grant_idx  (report_idx)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      report_valid_reg <= 1'b0;
      report_trk_reg   <= {TRK_W{1'b0}};
    end else begin
      report_valid_reg <= report_now;
      report_trk_reg   <= report_idx;
    end
  end

  assign timeout_valid = report_valid_reg;
  assign timeout_trk   = report_trk_reg;

endmodule
