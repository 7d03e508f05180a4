// ============================================================================
// cvh_recover_chk.sv
// Assertions for the set recovery sequencer
// ============================================================================
`include "cvh_defs.vh"

module cvh_recover_chk #(
    parameter SF_SETS = 8192
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic [                  2:0] state_reg,
    input logic                         active_reg,
    input logic [  $clog2(SF_SETS)-1:0] active_set_reg,
    input logic                         wait_reg,
    input logic [  $clog2(SF_SETS)-1:0] wait_set_reg,
    input logic                         trk_busy_reg,
    input logic                         vic_busy_reg,
    input logic                         rsp_owed,
    input logic                         rsv_req,
    input logic                         rsv_done,
    input logic                         snp_req,
    input logic                         row_req,
    input logic                         row_done,
    input logic                         time_valid,
    input logic [                 15:0] time_cycles
);

  localparam [2:0] S_IDLE = 3'd0;
  localparam [2:0] S_RESERVE = 3'd2;
  localparam [2:0] S_COLLECT = 3'd4;
  localparam [2:0] S_SETTLE = 3'd5;
  localparam [2:0] S_WRITE = 3'd6;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // ==========================================================================
  // Marks
  // ==========================================================================

  a_wait_behind_active :
  assert property (wait_reg |-> active_reg)
  else $error("%m: a set waits with none in recovery");

  a_marks_apart :
  assert property (active_reg && wait_reg |-> active_set_reg != wait_set_reg)
  else $error("%m: set %0d marked twice", active_set_reg);

  a_active_stable :
  assert property (state_reg != S_IDLE && !row_done |=> active_set_reg == $past(active_set_reg))
  else $error("%m: set changed during its recovery");

  a_busy_only_active :
  assert property (state_reg != S_IDLE |-> active_reg)
  else $error("%m: sequence running with no set marked");

  // ==========================================================================
  // Sequence
  // ==========================================================================

  a_reserve_after_drain :
  assert property (state_reg == S_RESERVE && $past(state_reg) != S_RESERVE
                   |-> !$past(trk_busy_reg) && !$past(vic_busy_reg))
  else $error("%m: entries reserved while the set is still in use");

  a_reserve_ends :
  assert property (rsv_req && rsv_done |=> !rsv_req)
  else $error("%m: reservation held after it was complete");

  a_snoop_after_reserve :
  assert property (snp_req |-> !rsv_req)
  else $error("%m: snoop requested before the entries were reserved");

  a_owed_from_snoop :
  assert property ($rose(state_reg == S_COLLECT) |-> rsp_owed)
  else $error("%m: collecting with no SnpResp owed");

  a_release_answered :
  assert property ((state_reg == S_SETTLE || state_reg == S_WRITE) |-> !rsp_owed)
  else $error("%m: set released while a core owes its SnpResp");

  a_done_on_request :
  assert property (row_done |-> row_req)
  else $error("%m: row written without a request");

  a_time_reported :
  assert property (time_valid |-> time_cycles != 16'd0)
  else $error("%m: zero recovery time");

  // Recovery time of each release, for the run log
  always_ff @(posedge clk) begin
    if (rst_n && time_valid) begin
      $display("%m: set released %0d cycles after detection", time_cycles);
    end
  end

  c_collect :
  cover property (state_reg == S_COLLECT);

endmodule

bind cvh_recover cvh_recover_chk #(
    .SF_SETS(SF_SETS)
) u_recover_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .state_reg     (state_reg),
    .active_reg    (active_reg),
    .active_set_reg(active_set_reg),
    .wait_reg      (wait_reg),
    .wait_set_reg  (wait_set_reg),
    .trk_busy_reg  (trk_busy_reg),
    .vic_busy_reg  (vic_busy_reg),
    .rsp_owed      (rsp_owed),
    .rsv_req       (rsv_req),
    .rsv_done      (rsv_done),
    .snp_req       (snp_req),
    .row_req       (row_req),
    .row_done      (row_done),
    .time_valid    (time_valid),
    .time_cycles   (time_cycles)
);
