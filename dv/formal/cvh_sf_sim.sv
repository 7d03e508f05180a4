// ============================================================================
// cvh_sf_sim.sv
// Random simulation of the snoop-filter proof wrapper
// ============================================================================
`include "cvh_defs.vh"
`include "cvh_regs.vh"

// The real row decoder is simulated here, in place of the pass-through of
// the proof. Requests use four cores and 16 lines so that lines are shared.
module cvh_sf_sim #(
    parameter CYCLES = 20000,
    parameter EPOCH  = 2000,
    parameter SEED   = 1
);

  localparam SF_SETS = 4;
  localparam TRACKERS = 8;
  localparam SET_W = $clog2(SF_SETS);
  localparam TRK_W = $clog2(TRACKERS);

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   cycle = 0;
  int   seed_state = SEED;

  always #5 clk = ~clk;

  function automatic int unsigned draw(input int unsigned range);
    return $unsigned($random(seed_state)) % range;
  endfunction

  // ==========================================================================
  // Wrapper
  // ==========================================================================

  logic                              new_valid = 1'b0;
  logic [                 TRK_W-1:0] new_trk = '0;
  logic [         `CVH_REQ_OP_W-1:0] new_opcode = '0;
  logic [             `CVH_LA_W-1:0] new_la = '0;
  logic [           `CVH_CORE_W-1:0] new_src = '0;
  logic                              rep_valid = 1'b0;
  logic [                 TRK_W-1:0] rep_trk = '0;
  logic [         `CVH_REQ_OP_W-1:0] rep_opcode = '0;
  logic [             `CVH_LA_W-1:0] rep_la = '0;
  logic [           `CVH_CORE_W-1:0] rep_src = '0;
  logic [                      11:0] bw_ways = '0;
  logic                              bw_full = 1'b0;
  logic                              fg_ready = 1'b0;
  logic                              rc_query_hit = 1'b0;
  logic [            `CVH_VIC_W-1:0] rc_query_vic = '0;
  logic                              rc_entry_ok = 1'b0;
  logic [          `CVH_SLICE_W-1:0] slice_id = '0;
  logic                              scrub_en = 1'b0;
  logic [`CVH_SCRUB_RATE_RATE_W-1:0] scrub_rate = '0;
  logic                              rcv_drop = 1'b0;
  logic [                       1:0] rcv_park_valid = '0;
  logic [               2*SET_W-1:0] rcv_park_set = '0;
  logic                              rcv_row_req = 1'b0;
  logic [                 SET_W-1:0] rcv_row_set = '0;

  cvh_sf_prop #(
      .SF_SETS (SF_SETS),
      .TRACKERS(TRACKERS)
  ) u_prop (
      .clk           (clk),
      .rst_n         (rst_n),
      .new_valid     (new_valid),
      .new_trk       (new_trk),
      .new_opcode    (new_opcode),
      .new_la        (new_la),
      .new_src       (new_src),
      .rep_valid     (rep_valid),
      .rep_trk       (rep_trk),
      .rep_opcode    (rep_opcode),
      .rep_la        (rep_la),
      .rep_src       (rep_src),
      .bw_ways       (bw_ways),
      .bw_full       (bw_full),
      .fg_ready      (fg_ready),
      .rc_query_hit  (rc_query_hit),
      .rc_query_vic  (rc_query_vic),
      .rc_entry_ok   (rc_entry_ok),
      .slice_id      (slice_id),
      .scrub_en      (scrub_en),
      .scrub_rate    (scrub_rate),
      .rcv_drop      (rcv_drop),
      .rcv_park_valid(rcv_park_valid),
      .rcv_park_set  (rcv_park_set),
      .rcv_row_req   (rcv_row_req),
      .rcv_row_set   (rcv_row_set)
  );

  // ==========================================================================
  // Stimulus
  // ==========================================================================

  function automatic logic [`CVH_REQ_OP_W-1:0] pick_opcode();
    case (draw(
        8
    ))
      0, 1:    return `CVH_REQ_READ_SHARED;
      2:       return `CVH_REQ_READ_UNIQUE;
      3:       return `CVH_REQ_MAKE_UNIQUE;
      4:       return `CVH_REQ_WRITE_BACK;
      5:       return `CVH_REQ_EVICT;
      6:       return `CVH_REQ_ATOMIC;
      default: return `CVH_REQ_IO_READ;
    endcase
  endfunction

  // Line bits above bit 3 carry the set, and the tag starts at bit 5
  function automatic logic [`CVH_LA_W-1:0] pick_line();
    return `CVH_LA_W'(draw(16)) << 3;
  endfunction

  always @(negedge clk) begin
    cycle <= cycle + 1;
    rst_n <= (cycle % EPOCH) >= 3;

    new_valid      = draw(3) == 0;
    new_trk        = TRK_W'(draw(TRACKERS));
    new_opcode     = pick_opcode();
    new_la         = pick_line();
    new_src        = `CVH_CORE_W'(draw(4));
    rep_valid      = draw(6) == 0;
    rep_trk        = TRK_W'(draw(TRACKERS));
    rep_opcode     = pick_opcode();
    rep_la         = pick_line();
    rep_src        = `CVH_CORE_W'(draw(4));
    bw_ways        = draw(4) == 0 ? 12'(draw(4096)) : '0;
    bw_full        = draw(50) == 0;
    fg_ready       = draw(2) == 0;
    rc_query_hit   = draw(40) == 0;
    rc_query_vic   = `CVH_VIC_W'(draw(16));
    rc_entry_ok    = draw(8) != 0;
    scrub_en       = draw(100) != 0;
    scrub_rate     = `CVH_SCRUB_RATE_RATE_W'(1 + draw(32));
    rcv_drop       = draw(200) == 0;
    rcv_park_valid = draw(30) == 0 ? 2'(draw(4)) : '0;
    rcv_park_set   = (2 * SET_W)'(draw(16));
    rcv_row_req    = draw(100) == 0;
    rcv_row_set    = SET_W'(draw(SF_SETS));
  end

  // ==========================================================================
  // Events and end of run
  // ==========================================================================

  int unique_writes = 0;
  int shared_writes = 0;
  int unique_after_shared = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (u_prop.unique_write && u_prop.request) unique_writes++;
      if (u_prop.shared_write) shared_writes++;
      if (u_prop.unique_write && u_prop.request && u_prop.shared_seen_reg
          && u_prop.u_sf.p4_set_reg == u_prop.shared_set_reg
          && u_prop.u_sf.p4_tag_reg == u_prop.shared_tag_reg) begin
        unique_after_shared++;
      end
    end
    if (cycle == CYCLES) begin
      $display("unique writes %0d, shared writes %0d, unique after shared %0d", unique_writes,
               shared_writes, unique_after_shared);
      if (unique_writes == 0 || shared_writes == 0 || unique_after_shared == 0) begin
        $display("FAIL: an event was not reached in %0d cycles", CYCLES);
        $fatal(1);
      end
      $display("PASS: %0d cycles, no assertion failed", CYCLES);
      $finish;
    end
  end

endmodule
