// ============================================================================
// cvh_slice_sim.sv
// Random simulation of the slice proof wrapper
// ============================================================================
`include "cvh_defs.vh"

// Drives the free inputs of cvh_slice_prop from a fixed seed. The wrapper's
// model keeps every input legal, Verilator checks its assumptions and every
// bound checker as assertions, and the run fails unless Grants, snoops and a
// Grant followed by its data and CompAck are seen.
module cvh_slice_sim #(
    parameter CYCLES = 20000,
    parameter SEED   = 7
);

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   cycle = 0;
  int   seed_state = SEED;

  always #5 clk = ~clk;

  logic       req_go;
  logic       req_core;
  logic       req_line;
  logic [2:0] req_op;
  logic [1:0] ans_go;
  logic [1:0] ans_core;
  logic [1:0] ans_line;
  logic [1:0] ans_ack;
  logic       dat_go;
  logic       dat_core;
  logic       dat_line;
  logic       dat_wdata;
  logic       drop_go;
  logic       store_go;
  logic       side_core;
  logic       side_line;
  logic       snp_accept;
  logic       rsp_accept;
  logic       mdat_accept;
  logic       ar_accept;
  logic       r_go;
  logic [2:0] r_pick;
  logic [1:0] r_resp;
  logic       aw_accept;
  logic       w_accept;
  logic       b_go;
  logic       b_error;

  cvh_slice_prop u_prop (
      .clk        (clk),
      .rst_n      (rst_n),
      .req_go     (req_go),
      .req_core   (req_core),
      .req_line   (req_line),
      .req_op     (req_op),
      .ans_go     (ans_go),
      .ans_core   (ans_core),
      .ans_line   (ans_line),
      .ans_ack    (ans_ack),
      .dat_go     (dat_go),
      .dat_core   (dat_core),
      .dat_line   (dat_line),
      .dat_wdata  (dat_wdata),
      .drop_go    (drop_go),
      .store_go   (store_go),
      .side_core  (side_core),
      .side_line  (side_line),
      .snp_accept (snp_accept),
      .rsp_accept (rsp_accept),
      .mdat_accept(mdat_accept),
      .ar_accept  (ar_accept),
      .r_go       (r_go),
      .r_pick     (r_pick),
      .r_resp     (r_resp),
      .aw_accept  (aw_accept),
      .w_accept   (w_accept),
      .b_go       (b_go),
      .b_error    (b_error)
  );

  // ==========================================================================
  // Stimulus
  // ==========================================================================

  always @(negedge clk) begin
    cycle <= cycle + 1;
    rst_n <= 1'b1;
    {req_go, req_core, req_line, req_op} = 6'($random(seed_state));
    {ans_go, ans_core, ans_ack, ans_line} = 8'($random(seed_state));
    {dat_go, dat_core, dat_wdata, dat_line, drop_go, store_go, side_core, side_line} =
        8'($random(seed_state));
    {snp_accept, rsp_accept, mdat_accept, ar_accept, r_go, aw_accept, w_accept, b_go, b_error,
     r_pick, r_resp} = 14'($random(seed_state));
    drop_go = drop_go && ($random(seed_state) % 8 == 0);
  end

  // ==========================================================================
  // Events
  // ==========================================================================

  int grants = 0;
  int snoops = 0;
  int beats = 0;

  always @(posedge clk) begin
    if (u_prop.m_rsp_valid && u_prop.m_rsp_ready && u_prop.m_rsp_opcode == `CVH_MRSP_GRANT) begin
      grants++;
    end
    if (u_prop.m_snp_valid && u_prop.m_snp_ready) snoops++;
    if (u_prop.m_dat_valid && u_prop.m_dat_ready) beats++;
    if (cycle == CYCLES) begin
      $display("grants %0d, snoops %0d, data beats %0d, lines with Grant, data and CompAck %b",
               grants, snoops, beats, u_prop.seq_acked_reg);
      if (grants == 0 || snoops == 0 || u_prop.seq_acked_reg == '0) begin
        $display("FAIL: the model stopped or an event was not reached in %0d cycles", CYCLES);
        $fatal(1);
      end
      $display("PASS: %0d cycles, no assertion failed", CYCLES);
      $finish;
    end
  end

endmodule
