// ============================================================================
// cvh_prop_sim.sv
// Random simulation of the unit proof wrappers
// ============================================================================
`include "cvh_defs.vh"

// The wrappers are driven with random inputs that keep their assumptions,
// which Verilator checks as assertions, for CYCLES cycles from a fixed seed.
// Any failing assertion stops the run. Reset is pulsed every EPOCH cycles,
// and the FIFO tags and the watched requester change only in reset.
module cvh_prop_sim #(
    parameter CYCLES = 4000,
    parameter EPOCH  = 200,
    parameter SEED   = 1
);

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   cycle = 0;
  int   seed_state = SEED;

  always #5 clk = ~clk;

  function automatic int unsigned draw(input int unsigned range);
    return $unsigned($random(seed_state)) % range;
  endfunction

  // ==========================================================================
  // FIFO, 4 entries
  // ==========================================================================

  logic       fifo_push;
  logic [3:0] fifo_push_data;
  logic       fifo_pop;
  logic [3:0] fifo_first_tag;
  logic [3:0] fifo_second_tag;

  cvh_fifo_prop #(
      .WIDTH(4),
      .DEPTH(4)
  ) u_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (fifo_push),
      .push_data (fifo_push_data),
      .pop       (fifo_pop),
      .first_tag (fifo_first_tag),
      .second_tag(fifo_second_tag)
  );

  // ==========================================================================
  // Round-robin arbiter, 4 requesters
  // ==========================================================================

  logic [3:0] arb_req;
  logic       arb_advance;
  logic [1:0] arb_watch;

  cvh_rr_arb_prop #(
      .N(4)
  ) u_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (arb_req),
      .advance(arb_advance),
      .watch  (arb_watch)
  );

  // ==========================================================================
  // Retry queue, 4 cores
  // ==========================================================================

  logic                   rty_retry_valid;
  logic [`CVH_CORE_W-1:0] rty_retry_core;
  logic                   rty_grant_valid;
  logic                   rty_use_valid;
  logic [`CVH_CORE_W-1:0] rty_use_core;
  logic                   rty_waiting;
  logic [`CVH_CORE_W-1:0] rty_head_core;
  logic [            3:0] rty_resv_held;

  cvh_ingress_retry_prop #(
      .CORES   (4),
      .TRACKERS(64)
  ) u_retry (
      .clk        (clk),
      .rst_n      (rst_n),
      .retry_valid(rty_retry_valid),
      .retry_core (rty_retry_core),
      .grant_valid(rty_grant_valid),
      .use_valid  (rty_use_valid),
      .use_core   (rty_use_core),
      .waiting    (rty_waiting),
      .head_core  (rty_head_core),
      .resv_held  (rty_resv_held)
  );

  // ==========================================================================
  // Stimulus
  // ==========================================================================

  // The tags and the watched requester start from the values that the
  // first $past sample holds
  initial begin
    fifo_first_tag  = 4'd0;
    fifo_second_tag = 4'd1;
    arb_watch       = 2'd0;
    fifo_push       = 1'b0;
    fifo_push_data  = 4'd0;
    fifo_pop        = 1'b0;
    arb_req         = 4'd0;
    arb_advance     = 1'b0;
    rty_retry_valid = 1'b0;
    rty_retry_core  = '0;
    rty_grant_valid = 1'b0;
    rty_use_valid   = 1'b0;
    rty_use_core    = '0;
  end

  // Counts of events that the run must reach
  int fifo_first_out = 0;
  int fifo_second_out = 0;
  int arb_grants = 0;
  int rty_uses = 0;
  int rty_requeues = 0;

  always @(negedge clk) begin
    cycle <= cycle + 1;
    rst_n <= (cycle % EPOCH) >= 3;
    if ((cycle % EPOCH) < 3) begin
      fifo_first_tag  = 4'(draw(16));
      fifo_second_tag = fifo_first_tag + 4'(1 + draw(15));
      arb_watch       = 2'(draw(4));
    end

    // FIFO: a tag value is pushed at most once, the second after the first
    fifo_push      = draw(3) != 0;
    fifo_pop       = draw(2) != 0;
    fifo_push_data = 4'(draw(16));
    if ((fifo_push_data == fifo_first_tag && u_fifo.first_sent)
        || (fifo_push_data == fifo_second_tag && (u_fifo.second_sent || !u_fifo.first_sent))) begin
      fifo_push = 1'b0;
    end

    // Arbiter: every input but the watched index is free
    arb_req     = 4'(draw(16));
    arb_advance = draw(4) != 0;

    // Retry queue: bounded retries and reservations, a core uses only a
    // reservation it holds
    rty_retry_core  = `CVH_CORE_W'(draw(4));
    rty_retry_valid = draw(3) == 0;
    rty_grant_valid = draw(3) == 0 && u_retry.resv_total < 64;
    rty_use_core    = `CVH_CORE_W'(draw(4));
    rty_use_valid   = draw(2) == 0 && u_retry.model_resv[rty_use_core[1:0]] != '0;
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (u_fifo.pop_accept && u_fifo.pop_data == fifo_first_tag && u_fifo.first_in) fifo_first_out++;
      if (u_fifo.pop_accept && u_fifo.pop_data == fifo_second_tag && u_fifo.second_in) begin
        fifo_second_out++;
      end
      if (u_arb.grant_valid && u_arb.advance) arb_grants++;
      if (rty_use_valid) rty_uses++;
      if (u_retry.head_requeue) rty_requeues++;
    end
    if (cycle == CYCLES) begin
      $display("fifo tags out %0d %0d, arbiter grants %0d, retry uses %0d, requeues %0d",
               fifo_first_out, fifo_second_out, arb_grants, rty_uses, rty_requeues);
      if (fifo_first_out == 0 || fifo_second_out == 0 || arb_grants == 0 || rty_uses == 0
          || rty_requeues == 0) begin
        $display("FAIL: an event was not reached in %0d cycles", CYCLES);
        $fatal(1);
      end
      $display("PASS: %0d cycles, no assertion failed", CYCLES);
      $finish;
    end
  end

endmodule
