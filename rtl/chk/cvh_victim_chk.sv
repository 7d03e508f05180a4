// ============================================================================
// cvh_victim_chk.sv
// Victim entry allocation and ordering checks
// ============================================================================
`include "cvh_defs.vh"

module cvh_victim_chk #(
    parameter VICTIMS = 64
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  vic_free_valid,
    input logic [`CVH_VIC_W-1:0] vic_free_idx,
    input logic                  vic_alloc_valid,
    input logic [ `CVH_LA_W-1:0] vic_alloc_la,
    input logic                  s_dat_valid,
    input logic                  s_dat_ready,
    input logic                  s_dat_beat,
    input logic                  s_dat_crd,
    input logic                  vd_wr_valid,
    input logic [`CVH_VIC_W-1:0] vd_wr_entry,
    input logic [   VICTIMS-1:0] vic_wr_req,
    input logic                  wr_issue_valid,
    input logic [`CVH_VIC_W-1:0] wr_issue_vic,
    input logic                  wr_done_valid,
    input logic [`CVH_VIC_W-1:0] wr_done_vic,
    input logic [ `CVH_LA_W-1:0] hold_la,
    input logic                  hold_hit
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // --------------------------------------------------------------------------
  // Reference entry state
  // --------------------------------------------------------------------------
  logic   [  VICTIMS-1:0] occupied;
  logic   [  VICTIMS-1:0] issued;
  logic   [`CVH_LA_W-1:0] line     [VICTIMS];
  longint                 born     [VICTIMS];
  longint                 now;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      occupied <= '0;
      issued   <= '0;
      now      <= 0;
    end else begin
      now <= now + 1;
      if (vic_alloc_valid) begin
        occupied[vic_free_idx] <= 1'b1;
        issued[vic_free_idx]   <= 1'b0;
        line[vic_free_idx]     <= vic_alloc_la;
        born[vic_free_idx]     <= now;
      end
      if (wr_issue_valid) issued[wr_issue_vic] <= 1'b1;
      if (wr_done_valid) begin
        occupied[wr_done_vic] <= 1'b0;
        issued[wr_done_vic]   <= 1'b0;
      end
    end
  end

  // Requests that jump an older entry of the same line, and the expected hold
  logic [VICTIMS-1:0] jumped;
  logic               hold_expect;

  always_comb begin
    hold_expect = 1'b0;
    for (int v = 0; v < VICTIMS; v++) begin
      jumped[v] = 1'b0;
      if (occupied[v] && line[v] == hold_la) hold_expect = 1'b1;
      for (int u = 0; u < VICTIMS; u++) begin
        if (vic_wr_req[v] && u != v && occupied[u] && line[u] == line[v] && born[u] < born[v])
          jumped[v] = 1'b1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Allocation
  // --------------------------------------------------------------------------
  a_alloc_free :
  assert property (vic_alloc_valid |-> vic_free_valid && !occupied[vic_free_idx])
  else $error("%m: entry %0d allocated twice", vic_free_idx);

  a_offer_free :
  assert property (vic_free_valid |-> !occupied[vic_free_idx])
  else $error("%m: offered entry %0d is occupied", vic_free_idx);

  a_offer_stable :
  assert property (vic_free_valid && !vic_alloc_valid |=> vic_free_valid && $stable(vic_free_idx))
  else $error("%m: offered entry moved before use");

  // --------------------------------------------------------------------------
  // Data and ordering
  // --------------------------------------------------------------------------
  a_wdata_allocated :
  assert property (vd_wr_valid |-> occupied[vd_wr_entry])
  else $error("%m: WriteData into free entry %0d", vd_wr_entry);

  a_req_occupied :
  assert property ((vic_wr_req & ~occupied) == '0)
  else $error("%m: write request from a free entry");

  a_req_order :
  assert property (jumped == '0)
  else $error("%m: write request ahead of an older entry of its line");

  a_issue_once :
  assert property (wr_issue_valid |-> occupied[wr_issue_vic] && !issued[wr_issue_vic])
  else $error("%m: entry %0d issued twice or while free", wr_issue_vic);

  a_done_issued :
  assert property (wr_done_valid |-> issued[wr_done_vic])
  else $error("%m: response for entry %0d that was not issued", wr_done_vic);

  a_hold :
  assert property (hold_hit == hold_expect)
  else $error("%m: hold_hit %0b for line %h", hold_hit, hold_la);

  // --------------------------------------------------------------------------
  // Credits
  // --------------------------------------------------------------------------
  int credits;

  always_ff @(posedge clk) begin
    if (!rst_n) credits <= 0;
    else credits <= credits + int'(s_dat_crd) - int'(s_dat_valid && s_dat_ready && s_dat_beat);
  end

  a_credit_limit :
  assert property (credits <= `CVH_CRD_DAT)
  else $error("%m: %0d s_dat credits outstanding", credits);

endmodule

bind cvh_victim cvh_victim_chk #(
    .VICTIMS(VICTIMS)
) u_victim_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .vic_free_valid (vic_free_valid),
    .vic_free_idx   (vic_free_idx),
    .vic_alloc_valid(vic_alloc_valid),
    .vic_alloc_la   (vic_alloc_la),
    .s_dat_valid    (s_dat_valid),
    .s_dat_ready    (s_dat_ready),
    .s_dat_beat     (s_dat_beat),
    .s_dat_crd      (s_dat_crd),
    .vd_wr_valid    (vd_wr_valid),
    .vd_wr_entry    (vd_wr_row[`CVH_VIC_W:1]),
    .vic_wr_req     (vic_wr_req),
    .wr_issue_valid (wr_issue_valid),
    .wr_issue_vic   (wr_issue_vic),
    .wr_done_valid  (wr_done_valid),
    .wr_done_vic    (wr_done_vic),
    .hold_la        (hold_la),
    .hold_hit       (hold_hit)
);
