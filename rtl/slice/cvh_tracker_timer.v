// ============================================================================
// cvh_tracker_timer.v
// Tracker age watchdogs and timeout reports
// ============================================================================
`include "cvh_defs.vh"
`include "cvh_regs.vh"

module cvh_tracker_timer #(
    parameter TRACKERS  = 64,
    // Cycles per tick as a power of two; 8 in the product, lower only in unit benches
    parameter TICK_LOG2 = 8
) (
    input  wire                            clk,
    input  wire                            rst_n,
    input  wire                            timeout_en,
    input  wire [`CVH_TIMEOUT_LIMIT_W-1:0] timeout_limit,
    input  wire                            alloc_valid,
    input  wire [((TRACKERS > 1) ? $clog2(TRACKERS) : 1)-1:0] alloc_trk,
    input  wire [            TRACKERS-1:0] live,
    input  wire [          TRACKERS*6-1:0] wait_flags,
    input  wire                            report_ready,
    output wire                            report_due,
    output wire                            timeout_valid,
    output wire [((TRACKERS > 1) ? $clog2(TRACKERS) : 1)-1:0] timeout_trk,
    output wire [                     5:0] timeout_wait
);

  localparam TRK_W = (TRACKERS > 1) ? $clog2(TRACKERS) : 1;
  localparam AGE_W = `CVH_TIMEOUT_LIMIT_W;
  localparam PRE_W = (TICK_LOG2 > 0) ? TICK_LOG2 : 1;
  localparam PTR_W = (TRACKERS > 1) ? $clog2(TRACKERS) : 1;
  localparam integer LAST_INDEX = TRACKERS - 1;
  localparam [TRK_W-1:0] PTR_LAST = LAST_INDEX[TRK_W-1:0];

  // ==========================================================================
  // Tick count
  // ==========================================================================

  reg  [PRE_W-1:0] prescale_reg;
  reg  [AGE_W-1:0] now_reg;
  wire             tick = (TICK_LOG2 == 0) || (prescale_reg == {PRE_W{1'b1}});

  always @(posedge clk) begin
    if (!rst_n) begin
      prescale_reg <= {PRE_W{1'b0}};
      now_reg      <= {AGE_W{1'b0}};
    end else begin
      prescale_reg <= prescale_reg + 1'b1;
      if (tick) begin
        now_reg <= now_reg + 1'b1;
      end
    end
  end

  // ==========================================================================
  // Allocation tick per tracker
  // ==========================================================================

  // Each entry keeps the tick of its allocation in a register file. A pointer
  // visits one entry per cycle, so every entry is checked several times per
  // tick and no per-entry counters are needed.
  reg  [TRK_W-1:0] scan_reg;
  wire [AGE_W-1:0] birth;

  cvh_ram_1r1w #(
      .WIDTH(AGE_W),
      .DEPTH(TRACKERS)
  ) u_birth (
      .clk  (clk),
      .wen  (alloc_valid),
      .waddr(alloc_trk[PTR_W-1:0]),
      .wdata(now_reg),
      .ren  (1'b1),
      .raddr(scan_reg[PTR_W-1:0]),
      .rdata(birth)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      scan_reg <= {TRK_W{1'b0}};
    end else begin
      scan_reg <= (scan_reg == PTR_LAST) ? {TRK_W{1'b0}} : scan_reg + 1'b1;
    end
  end

  // ==========================================================================
  // Check pipeline
  // ==========================================================================

  // A reallocation of the entry while it is in the pipeline cancels the check,
  // because the age read belongs to the previous allocation.
  reg              read_valid_reg;
  reg  [TRK_W-1:0] read_trk_reg;
  reg              age_valid_reg;
  reg  [TRK_W-1:0] age_trk_reg;
  reg  [AGE_W-1:0] age_reg;
  reg [TRACKERS-1:0] reported_reg;

  wire             alloc_scan = alloc_valid && (alloc_trk == scan_reg);
  wire             alloc_read = alloc_valid && (alloc_trk == read_trk_reg);
  wire             alloc_age = alloc_valid && (alloc_trk == age_trk_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      read_valid_reg <= 1'b0;
      age_valid_reg  <= 1'b0;
    end else begin
      read_valid_reg <= !alloc_scan;
      age_valid_reg  <= read_valid_reg && !alloc_read;
    end
  end

  always @(posedge clk) begin
    read_trk_reg <= scan_reg;
    age_trk_reg  <= read_trk_reg;
    age_reg      <= now_reg - birth;
  end

  wire expired = age_valid_reg && !alloc_age && live[age_trk_reg] && !reported_reg[age_trk_reg]
                 && timeout_en && (timeout_limit != {AGE_W{1'b0}}) && (age_reg >= timeout_limit);

  wire [TRACKERS-1:0] alloc_mask = alloc_valid ? ({{(TRACKERS - 1) {1'b0}}, 1'b1} << alloc_trk)
                                               : {TRACKERS{1'b0}};
  // A report that finds the slot taken is left for the next visit
  wire report_take = expired && report_ready;

  wire [TRACKERS-1:0] report_mask = report_take ? ({{(TRACKERS - 1) {1'b0}}, 1'b1} << age_trk_reg)
                                                : {TRACKERS{1'b0}};

  always @(posedge clk) begin
    if (!rst_n) begin
      reported_reg <= {TRACKERS{1'b0}};
    end else begin
      reported_reg <= (reported_reg | report_mask) & ~alloc_mask;
    end
  end

  // ==========================================================================
  // Report
  // ==========================================================================

  reg             report_valid_reg;
  reg [TRK_W-1:0] report_trk_reg;
  reg [      5:0] report_wait_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      report_valid_reg <= 1'b0;
    end else begin
      report_valid_reg <= report_take;
    end
  end

  always @(posedge clk) begin
    report_trk_reg  <= age_trk_reg;
    report_wait_reg <= wait_flags[age_trk_reg*6+:6];
  end

  assign report_due    = expired;
  assign timeout_valid = report_valid_reg;
  assign timeout_trk   = report_trk_reg;
  assign timeout_wait  = report_wait_reg;

endmodule
