// ============================================================================
// cvh_ingress_retry.v
// Retried requesters and reservations of one class
// ============================================================================
`include "cvh_defs.vh"

module cvh_ingress_retry #(
    parameter CORES = `CVH_CORES
) (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire                   retry_valid,
    input  wire [`CVH_CORE_W-1:0] retry_core,
    input  wire                   grant_valid,
    input  wire                   use_valid,
    input  wire [`CVH_CORE_W-1:0] use_core,
    output wire                   waiting,
    output wire [`CVH_CORE_W-1:0] head_core,
    output wire [      CORES-1:0] resv_held
);

  localparam CORE_W = `CVH_CORE_W;
  localparam PTR_W = $clog2(CORES);
  localparam QCNT_W = $clog2(CORES + 1);

  // A core has at most one transaction per ID outstanding, so its retries
  // of one class never exceed the ID space.
  localparam RETRY_W = `CVH_TXN_W + 1;
  localparam RESV_W = `CVH_TRK_W + 1;

  // ==========================================================================
  // Queue of waiting cores
  // ==========================================================================

  // Each core is queued at most once, so the queue never overflows. The
  // granted core can re-enter in the same cycle as a newly retried one, so
  // the tail takes two writes.
  reg [CORE_W-1:0] queue_reg[0:CORES-1];
  reg [PTR_W-1:0] head_reg;
  reg [PTR_W-1:0] tail_reg;
  reg [QCNT_W-1:0] count_reg;

  reg [RETRY_W-1:0] retry_cnt_reg[0:CORES-1];
  reg [RESV_W-1:0] resv_cnt_reg[0:CORES-1];

  wire [CORE_W-1:0] grant_core = queue_reg[head_reg];
  wire [RETRY_W-1:0] grant_retries = retry_cnt_reg[grant_core];
  wire [RETRY_W-1:0] new_retries = retry_cnt_reg[retry_core];

  wire grant_take = grant_valid && (count_reg != {QCNT_W{1'b0}});
  wire same_core = retry_core == grant_core;

  // Re-entry of the granted core
  wire requeue_grant = grant_take && ((grant_retries != {{(RETRY_W - 1) {1'b0}}, 1'b1})
                                      || (retry_valid && same_core));

  // First retry of a core that is not queued
  wire requeue_new = retry_valid && (new_retries == {RETRY_W{1'b0}}) && !(grant_take && same_core);

  wire [PTR_W-1:0] new_slot = requeue_grant ? tail_reg + 1'b1 : tail_reg;

  assign waiting   = count_reg != {QCNT_W{1'b0}};
  assign head_core = grant_core;

  // Queue storage
  always @(posedge clk) begin
    if (requeue_grant) begin
      queue_reg[tail_reg] <= grant_core;
    end
    if (requeue_new) begin
      queue_reg[new_slot] <= retry_core;
    end
  end

  // Pointers
  always @(posedge clk) begin
    if (!rst_n) begin
      head_reg  <= {PTR_W{1'b0}};
      tail_reg  <= {PTR_W{1'b0}};
      count_reg <= {QCNT_W{1'b0}};
    end else begin
      if (grant_take) begin
        head_reg <= head_reg + 1'b1;
      end
      tail_reg  <= tail_reg + {{(PTR_W - 1) {1'b0}}, requeue_grant}
                            + {{(PTR_W - 1) {1'b0}}, requeue_new};
      count_reg <= count_reg + {{(QCNT_W - 1) {1'b0}}, requeue_grant}
                             + {{(QCNT_W - 1) {1'b0}}, requeue_new}
                             - {{(QCNT_W - 1) {1'b0}}, grant_take};
    end
  end

  // ==========================================================================
  // Per-core counts
  // ==========================================================================

  // At most two cores change a count in one cycle, so each count has one
  // incremented and one decremented value, computed once and written by core.
  wire [RESV_W-1:0] grant_resv = resv_cnt_reg[grant_core];
  wire [RESV_W-1:0] use_resv = resv_cnt_reg[use_core];
  wire [RETRY_W-1:0] retry_up = new_retries + 1'b1;
  wire [RETRY_W-1:0] retry_down = grant_retries - 1'b1;
  wire [RESV_W-1:0] resv_up = grant_resv + 1'b1;
  wire [RESV_W-1:0] resv_down = use_resv - 1'b1;

  integer c;
  always @(posedge clk) begin
    if (!rst_n) begin
      for (c = 0; c < CORES; c = c + 1) begin
        retry_cnt_reg[c] <= {RETRY_W{1'b0}};
        resv_cnt_reg[c]  <= {RESV_W{1'b0}};
      end
    end else begin
      for (c = 0; c < CORES; c = c + 1) begin
        if (retry_valid && (retry_core == c[CORE_W-1:0])) begin
          if (!(grant_take && (grant_core == c[CORE_W-1:0]))) begin
            retry_cnt_reg[c] <= retry_up;
          end
        end else if (grant_take && (grant_core == c[CORE_W-1:0])) begin
          retry_cnt_reg[c] <= retry_down;
        end
        if (grant_take && (grant_core == c[CORE_W-1:0])) begin
          if (!(use_valid && (use_core == c[CORE_W-1:0]))) begin
            resv_cnt_reg[c] <= resv_up;
          end
        end else if (use_valid && (use_core == c[CORE_W-1:0])) begin
          resv_cnt_reg[c] <= resv_down;
        end
      end
    end
  end

  genvar g;
  generate
    for (g = 0; g < CORES; g = g + 1) begin : g_held
      assign resv_held[g] = resv_cnt_reg[g] != {RESV_W{1'b0}};
    end
  endgenerate

endmodule
