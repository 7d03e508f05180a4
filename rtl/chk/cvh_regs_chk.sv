// ============================================================================
// cvh_regs_chk.sv
// APB4 protocol and interrupt checks
// ============================================================================
`include "cvh_defs.vh"
`include "cvh_regs.vh"

module cvh_regs_chk (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        s_apb_psel,
    input logic                        s_apb_penable,
    input logic                        s_apb_pwrite,
    input logic [ `CVH_APB_ADDR_W-1:0] s_apb_paddr,
    input logic [ `CVH_APB_DATA_W-1:0] s_apb_pwdata,
    input logic [                 3:0] s_apb_pstrb,
    input logic [                 2:0] s_apb_pprot,
    input logic                        s_apb_pready,
    input logic                        s_apb_pslverr,
    input logic                        window_start,
    input logic [     `CVH_SLICES-1:0] win_valid,
    input logic [`CVH_ERR_CLASSES-1:0] irq_raw_reg,
    input logic [`CVH_ERR_CLASSES-1:0] irq_enable,
    input logic                        irq_error,
    input logic                        irq_timeout
);

  localparam CLASSES = `CVH_ERR_CLASSES;
  localparam [CLASSES-1:0] TIMEOUT_CLASSES = 1 << `CVH_ERR_CLASS_TIMEOUT;

  wire [CLASSES-1:0] status = irq_raw_reg & irq_enable;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // ==========================================================================
  // Requester side
  // ==========================================================================

  a_penable_needs_psel :
  assert property (s_apb_penable |-> s_apb_psel)
  else $error("%m: penable without psel");

  a_transfer_starts_with_setup :
  assert property (!s_apb_psel |=> !s_apb_penable)
  else $error("%m: access phase without a setup phase");

  a_setup_then_access :
  assert property (s_apb_psel && !s_apb_penable |=> s_apb_psel && s_apb_penable)
  else $error("%m: setup phase not followed by an access phase");

  a_access_ends :
  assert property (s_apb_psel && s_apb_penable && s_apb_pready |=> !s_apb_penable)
  else $error("%m: penable held after the transfer completed");

  a_request_stable :
  assert property (s_apb_psel && !(s_apb_penable && s_apb_pready) |=> s_apb_psel && $stable(
      s_apb_paddr
  ) && $stable(
      s_apb_pwrite
  ) && $stable(
      s_apb_pwdata
  ) && $stable(
      s_apb_pstrb
  ) && $stable(
      s_apb_pprot
  ))
  else $error("%m: request changed before pready");

  // ==========================================================================
  // Completer side
  // ==========================================================================

  a_no_ready_in_reset :
  assert property (disable iff (1'b0) !rst_n |-> !s_apb_pready)
  else $error("%m: pready high during reset");

  a_error_with_ready :
  assert property (s_apb_pslverr |-> s_apb_pready)
  else $error("%m: pslverr without pready");

  a_window_wait_states :
  assert property (window_start |-> ##[1:5] s_apb_pready)
  else $error("%m: slice window took more than four wait states");

  a_one_window :
  assert property ($onehot0(win_valid))
  else $error("%m: more than one slice window selected");

  // ==========================================================================
  // Interrupts
  // ==========================================================================

  a_irq_error :
  assert property (irq_error == |(status & ~TIMEOUT_CLASSES))
  else $error("%m: irq_error disagrees with IRQ_STATUS");

  a_irq_timeout :
  assert property (irq_timeout == |(status & TIMEOUT_CLASSES))
  else $error("%m: irq_timeout disagrees with IRQ_STATUS");

endmodule

bind cvh_regs cvh_regs_chk u_regs_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .s_apb_psel   (s_apb_psel),
    .s_apb_penable(s_apb_penable),
    .s_apb_pwrite (s_apb_pwrite),
    .s_apb_paddr  (s_apb_paddr),
    .s_apb_pwdata (s_apb_pwdata),
    .s_apb_pstrb  (s_apb_pstrb),
    .s_apb_pprot  (s_apb_pprot),
    .s_apb_pready (s_apb_pready),
    .s_apb_pslverr(s_apb_pslverr),
    .window_start (window_start),
    .win_valid    (win_valid),
    .irq_raw_reg  (irq_raw_reg),
    .irq_enable   (irq_enable_reg[`CVH_ERR_CLASSES-1:0]),
    .irq_error    (irq_error),
    .irq_timeout  (irq_timeout)
);
