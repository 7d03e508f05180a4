// ============================================================================
// cvh_recover.v
// Snoop-filter set recovery sequencer
// ============================================================================
`include "cvh_defs.vh"

module cvh_recover #(
    parameter SF_SETS  = 8192,
    parameter TRACKERS = 64,
    parameter VICTIMS  = 64,
    parameter ACKS     = 16
) (
    input wire                    clk,
    input wire                    rst_n,
    input wire [`CVH_SLICE_W-1:0] slice_id,

    // Uncorrectable entry found by a pass or the scrubber
    input  wire                       det_valid,
    input  wire [$clog2(SF_SETS)-1:0] det_set,
    output wire                       det_drop,

    // Marked sets: slot 0 in recovery, slot 1 waiting
    output wire [                  1:0] park_valid,
    output wire [2*$clog2(SF_SETS)-1:0] park_set,
    output wire                         park_wake,

    // Trackers and recalls still using the set
    input wire [           TRACKERS-1:0] trk_looked,
    input wire [TRACKERS*`CVH_LA_W-1:0] trk_la,
    input wire [               ACKS-1:0] acking_valid,
    input wire [    ACKS*`CVH_LA_W-1:0] acking_la,
    input wire [            VICTIMS-1:0] vic_recalling,
    input wire [ VICTIMS*`CVH_LA_W-1:0] vic_la,

    // Victim entries
    output wire                       rsv_req,
    input  wire                       rsv_done,
    input  wire [$clog2(VICTIMS)-1:0] rsv_first,
    output wire                       rsv_release,

    // SnpInvalidateSet and its responses
    output wire                                      snp_req,
    output wire [                     `CVH_LA_W-1:0] snp_la,
    output wire [                     `CVH_LA_W-1:0] snp_mask,
    output wire                                      collect,
    input  wire                                      vic_snp_sent_valid,
    input  wire [               $clog2(VICTIMS)-1:0] vic_snp_sent_vic,
    input  wire                                      rsp_owed,

    // Row write
    output wire                       row_req,
    output wire [$clog2(SF_SETS)-1:0] row_set,
    input  wire                       row_done,

    // Status
    output wire        recovering,
    output wire        time_valid,
    output wire [15:0] time_cycles
);

  localparam SET_W = $clog2(SF_SETS);
  localparam LA_W = `CVH_LA_W;
  localparam SET_LSB = 3;

  // Lookups already past P3 when a set is marked, and responses still in the
  // s_dat intake when the last SnpResp is counted, are covered by these waits.
  localparam SETTLE = 4;
  localparam WAKE = 4;
  localparam STEP_W = 3;

  localparam [2:0] S_IDLE = 3'd0;
  localparam [2:0] S_DRAIN = 3'd1;
  localparam [2:0] S_RESERVE = 3'd2;
  localparam [2:0] S_SNOOP = 3'd3;
  localparam [2:0] S_COLLECT = 3'd4;
  localparam [2:0] S_SETTLE = 3'd5;
  localparam [2:0] S_WRITE = 3'd6;

  // ==========================================================================
  // Marked sets
  // ==========================================================================

  reg  [      2:0] state_reg;
  reg  [      2:0] state_next;
  reg              active_reg;
  reg  [SET_W-1:0] active_set_reg;
  reg  [     15:0] active_age_reg;
  reg              wait_reg;
  reg  [SET_W-1:0] wait_set_reg;
  reg  [     15:0] wait_age_reg;

  wire             finish = (state_reg == S_WRITE) && row_done;
  wire             det_known = (active_reg && det_set == active_set_reg)
                               || (wait_reg && det_set == wait_set_reg);
  wire             det_new = det_valid && !det_known;

  // A third set found while two are marked is not recorded, and the read
  // that found it counts nothing. A lookup that found it stays parked until
  // the next release and replays, and the scrubber reads such a set again.
  wire             take_active = det_new && (!active_reg || finish) && !wait_reg;
  wire             take_wait = det_new && !take_active && !wait_reg;
  wire             take_moved = det_new && finish && wait_reg;

  assign det_drop = det_new && !take_active && !take_wait && !take_moved;

  function [15:0] age_step(input [15:0] age);
    age_step = (age == 16'hffff) ? age : age + 16'd1;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      active_reg     <= 1'b0;
      active_set_reg <= {SET_W{1'b0}};
      active_age_reg <= 16'd0;
      wait_reg       <= 1'b0;
      wait_set_reg   <= {SET_W{1'b0}};
      wait_age_reg   <= 16'd0;
    end else begin
      if (finish && wait_reg) begin
        active_reg     <= 1'b1;
        active_set_reg <= wait_set_reg;
        active_age_reg <= age_step(wait_age_reg);
      end else if (take_active) begin
        active_reg     <= 1'b1;
        active_set_reg <= det_set;
        active_age_reg <= 16'd1;
      end else if (finish) begin
        active_reg <= 1'b0;
      end else begin
        active_age_reg <= age_step(active_age_reg);
      end

      if (finish && wait_reg) begin
        wait_reg     <= det_new;
        wait_set_reg <= det_set;
        wait_age_reg <= 16'd1;
      end else if (take_wait) begin
        wait_reg     <= 1'b1;
        wait_set_reg <= det_set;
        wait_age_reg <= 16'd1;
      end else begin
        wait_age_reg <= age_step(wait_age_reg);
      end
    end
  end

  assign park_valid = {wait_reg, active_reg};
  assign park_set   = {wait_set_reg, active_set_reg};

  // ==========================================================================
  // Users of the set
  // ==========================================================================

  reg trk_busy_reg;
  reg vic_busy_reg;
  reg trk_any;
  reg vic_any;

  always @* begin : p_users
    integer t;
    integer v;
    integer a;
    trk_any = 1'b0;
    vic_any = 1'b0;
    for (t = 0; t < TRACKERS; t = t + 1) begin
      if (trk_looked[t] && trk_la[t*LA_W+SET_LSB+:SET_W] == active_set_reg) trk_any = 1'b1;
    end
    // A transaction released into the CompAck table still has its CompData
    // on the way, so SnpInvalidateSet must not overtake it
    for (a = 0; a < ACKS; a = a + 1) begin
      if (acking_valid[a] && acking_la[a*LA_W+SET_LSB+:SET_W] == active_set_reg) trk_any = 1'b1;
    end
    for (v = 0; v < VICTIMS; v = v + 1) begin
      if (vic_recalling[v] && vic_la[v*LA_W+SET_LSB+:SET_W] == active_set_reg) vic_any = 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      trk_busy_reg <= 1'b1;
      vic_busy_reg <= 1'b1;
    end else begin
      trk_busy_reg <= trk_any;
      vic_busy_reg <= vic_any;
    end
  end

  // ==========================================================================
  // Sequence
  // ==========================================================================

  reg [STEP_W-1:0] step_reg;
  reg              snp_pend_reg;

  wire             snp_sent = vic_snp_sent_valid && (vic_snp_sent_vic == rsv_first);
  wire             step_done = (step_reg == SETTLE[STEP_W-1:0]);

  always @* begin
    state_next = state_reg;
    case (state_reg)
      S_IDLE:    if (active_reg) state_next = S_DRAIN;
      S_DRAIN:   if (step_done && !trk_busy_reg && !vic_busy_reg) state_next = S_RESERVE;
      S_RESERVE: if (rsv_done) state_next = S_SNOOP;
      S_SNOOP:   if (snp_sent) state_next = S_COLLECT;
      S_COLLECT: if (!rsp_owed) state_next = S_SETTLE;
      S_SETTLE:  if (step_done) state_next = S_WRITE;
      S_WRITE:   if (row_done) state_next = S_IDLE;
      default:   state_next = S_IDLE;
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg    <= S_IDLE;
      step_reg     <= {STEP_W{1'b0}};
      snp_pend_reg <= 1'b0;
    end else begin
      state_reg <= state_next;
      if (state_next != state_reg) begin
        step_reg <= {STEP_W{1'b0}};
      end else if (!step_done) begin
        step_reg <= step_reg + {{(STEP_W - 1) {1'b0}}, 1'b1};
      end
      snp_pend_reg <= (state_reg == S_RESERVE && rsv_done) || (snp_pend_reg && !snp_sent);
    end
  end

  // ==========================================================================
  // Snoop address
  // ==========================================================================

  // Set bits from the set, tag bits zero, LA[2:0] chosen so that the line
  // hashes to this slice
  reg     [LA_W-1:0] snp_line;
  reg     [     2:0] snp_fold;
  integer            g;

  always @* begin
    snp_line = {LA_W{1'b0}};
    snp_line[SET_LSB+:SET_W] = active_set_reg;
    snp_fold = 3'd0;
    for (g = 1; g < LA_W / 3; g = g + 1) begin
      snp_fold = snp_fold ^ snp_line[3*g+:3];
    end
    snp_line[2:0] = slice_id ^ snp_fold;
  end

  assign snp_la   = snp_line;
  assign snp_mask = {{(LA_W - SET_LSB - SET_W) {1'b0}}, {SET_W{1'b1}}, {SET_LSB{1'b0}}};

  // ==========================================================================
  // Release
  // ==========================================================================

  reg [WAKE-1:0] wake_reg;
  reg            time_valid_reg;
  reg [    15:0] time_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      wake_reg       <= {WAKE{1'b0}};
      time_valid_reg <= 1'b0;
      time_reg       <= 16'd0;
    end else begin
      wake_reg       <= {wake_reg[WAKE-2:0], finish};
      time_valid_reg <= finish;
      if (finish) begin
        time_reg <= active_age_reg;
      end
    end
  end

  assign park_wake   = |wake_reg;
  assign rsv_req     = (state_reg == S_RESERVE);
  assign rsv_release = finish;
  assign snp_req     = snp_pend_reg;
  assign collect     = (state_reg == S_SNOOP) || (state_reg == S_COLLECT)
                       || (state_reg == S_SETTLE) || (state_reg == S_WRITE);
  assign row_req     = (state_reg == S_WRITE);
  assign row_set     = active_set_reg;
  assign recovering  = active_reg || wait_reg;
  assign time_valid  = time_valid_reg;
  assign time_cycles = time_reg;

endmodule
