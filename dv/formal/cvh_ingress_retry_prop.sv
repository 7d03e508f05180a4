// ============================================================================
// cvh_ingress_retry_prop.sv
// Formal properties of the retry queue and reservations
// ============================================================================
`include "cvh_defs.vh"

module cvh_ingress_retry_prop #(
    parameter CORES    = 4,
    parameter TRACKERS = 64
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   retry_valid,
    input  logic [`CVH_CORE_W-1:0] retry_core,
    input  logic                   grant_valid,
    input  logic                   use_valid,
    input  logic [`CVH_CORE_W-1:0] use_core,
    output logic                   waiting,
    output logic [`CVH_CORE_W-1:0] head_core,
    output logic [      CORES-1:0] resv_held
);

  localparam CORE_W  = `CVH_CORE_W;
  localparam PTR_W   = $clog2(CORES);
  localparam QCNT_W  = $clog2(CORES + 1);
  localparam RETRY_W = `CVH_TXN_W + 1;
  localparam RESV_W  = `CVH_TRK_W + 1;
  localparam SUM_W   = RESV_W + $clog2(CORES);

  cvh_ingress_retry #(
      .CORES(CORES)
  ) u_retry (
      .clk        (clk),
      .rst_n      (rst_n),
      .retry_valid(retry_valid),
      .retry_core (retry_core),
      .grant_valid(grant_valid),
      .use_valid  (use_valid),
      .use_core   (use_core),
      .waiting    (waiting),
      .head_core  (head_core),
      .resv_held  (resv_held)
  );

  // ==========================================================================
  // Reference queue
  // ==========================================================================

  // Entry 0 is the oldest waiting core. When a grant and a first retry fall
  // in one cycle, the granted core goes back to the tail ahead of the new one.
  logic [CORES-1:0][ CORE_W-1:0] model_queue;
  logic [CORES-1:0][RETRY_W-1:0] model_retries;
  logic [CORES-1:0][ RESV_W-1:0] model_resv;
  logic [ QCNT_W-1:0]            model_count;

  logic              model_grant;
  logic [CORE_W-1:0] model_head;
  logic              head_requeue;
  logic              new_enqueue;
  logic [SUM_W-1:0]  resv_total;

  assign model_grant  = grant_valid && (model_count != '0);
  assign model_head   = model_queue[0];
  assign head_requeue = model_grant && ((model_retries[model_head] != RETRY_W'(1))
                                        || (retry_valid && retry_core == model_head));
  assign new_enqueue  = retry_valid && (model_retries[retry_core] == '0);

  always_comb begin
    resv_total = '0;
    for (int core = 0; core < CORES; core++) resv_total = resv_total + SUM_W'(model_resv[core]);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      model_count <= '0;
      for (int core = 0; core < CORES; core++) begin
        model_queue[core]   <= '0;
        model_retries[core] <= '0;
        model_resv[core]    <= '0;
      end
    end else begin
      // Queue order
      for (int slot = 0; slot < CORES; slot++) begin
        logic [QCNT_W:0] kept;
        kept = {1'b0, model_count} - (QCNT_W + 1)'(model_grant);
        if (model_grant && slot < CORES - 1) model_queue[slot] <= model_queue[slot+1];
        if (head_requeue && slot == kept) model_queue[slot] <= model_head;
        if (new_enqueue && slot == kept + (QCNT_W + 1)'(head_requeue)) begin
          model_queue[slot] <= retry_core[CORE_W-1:0];
        end
      end
      model_count <= model_count - QCNT_W'(model_grant) + QCNT_W'(head_requeue)
                     + QCNT_W'(new_enqueue);

      // Counts per core
      for (int core = 0; core < CORES; core++) begin
        model_retries[core] <= model_retries[core]
                               + RETRY_W'(retry_valid && retry_core == core)
                               - RETRY_W'(model_grant && model_head == core);
        model_resv[core] <= model_resv[core]
                            + RESV_W'(model_grant && model_head == core)
                            - RESV_W'(use_valid && use_core == core);
      end
    end
  end

  // ==========================================================================
  // Environment
  // ==========================================================================

  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
  end

  // A core has at most 256 retried requests of a class, one per ID, the
  // slice reserves no more trackers than it has, and a core uses only a
  // reservation that it holds.
  m_core_range :
  assume property (@(posedge clk) retry_core < CORES && use_core < CORES);

  m_retry_limit :
  assume property (@(posedge clk) disable iff (!rst_n)
                   !retry_valid || model_retries[retry_core] < RETRY_W'(1 << `CVH_TXN_W));

  m_resv_limit :
  assume property (@(posedge clk) disable iff (!rst_n)
                   !model_grant || resv_total < SUM_W'(TRACKERS));

  m_use_held :
  assume property (@(posedge clk) disable iff (!rst_n)
                   !use_valid || model_resv[use_core] != '0);

  // ==========================================================================
  // Properties
  // ==========================================================================

  // Age order
  a_waiting :
  assert property (@(posedge clk) disable iff (!rst_n) waiting == (model_count != '0));

  a_head_order :
  assert property (@(posedge clk) disable iff (!rst_n) !waiting || head_core == model_head);

  // No reservation lost or invented
  for (genvar core = 0; core < CORES; core++) begin : g_core
    a_resv_held :
    assert property (@(posedge clk) disable iff (!rst_n)
                     resv_held[core] == (model_resv[core] != '0));

    // Counts match the reference
    logic [RETRY_W-1:0] retries;
    logic [ RESV_W-1:0] reserved;
    assign retries  = u_retry.retry_cnt_reg[core];
    assign reserved = u_retry.resv_cnt_reg[core];

    a_retry_count :
    assert property (@(posedge clk) disable iff (!rst_n) retries == model_retries[core]);

    a_resv_count :
    assert property (@(posedge clk) disable iff (!rst_n) reserved == model_resv[core]);
  end

  // ==========================================================================
  // Reachability
  // ==========================================================================

  c_full_turnover :
  cover property (@(posedge clk) disable iff (!rst_n)
                  model_count == QCNT_W'(CORES) && head_requeue && retry_valid);

  c_two_enqueues :
  cover property (@(posedge clk) disable iff (!rst_n) head_requeue && new_enqueue);

  c_grant_and_use :
  cover property (@(posedge clk) disable iff (!rst_n)
                  model_grant && use_valid && use_core == model_head);

  // ==========================================================================
  // Induction invariants
  // ==========================================================================

  // Queue storage and pointers follow the reference
  a_count :
  assert property (@(posedge clk) disable iff (!rst_n)
                   model_count <= QCNT_W'(CORES) && u_retry.count_reg == model_count
                   && u_retry.tail_reg == PTR_W'(u_retry.head_reg + model_count));

  for (genvar slot = 0; slot < CORES; slot++) begin : g_slot
    logic [CORE_W-1:0] stored;
    assign stored = u_retry.queue_reg[slot];

    a_slot :
    assert property (@(posedge clk) disable iff (!rst_n)
                     !(PTR_W'(slot - u_retry.head_reg) < model_count)
                     || stored == model_queue[PTR_W'(slot - u_retry.head_reg)]);

    a_slot_range :
    assert property (@(posedge clk) disable iff (!rst_n)
                     !(slot < model_count) || model_queue[slot] < CORES);
  end

  // The reference queue holds each core with retries left exactly once
  for (genvar core = 0; core < CORES; core++) begin : g_model
    logic [QCNT_W-1:0] copies;

    always_comb begin
      copies = '0;
      for (int slot = 0; slot < CORES; slot++) begin
        copies = copies + QCNT_W'(slot < model_count && model_queue[slot] == core);
      end
    end

    a_queued_once :
    assert property (@(posedge clk) disable iff (!rst_n)
                     copies == QCNT_W'(model_retries[core] != '0));
  end

endmodule
