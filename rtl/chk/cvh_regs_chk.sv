// ============================================================================
// cvh_regs_chk.sv
// APB4 protocol, identification and interrupt checks
// ============================================================================
`include "cvh_defs.vh"
`include "cvh_regs.vh"

module cvh_regs_chk #(
    parameter SF_SETS   = 8192,
    parameter MEM_READS = 48,
    parameter TRACKERS  = 64,
    parameter VICTIMS   = 64
) (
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
    input logic [ `CVH_APB_DATA_W-1:0] s_apb_prdata,
    input logic                        window_start,
    input logic [     `CVH_SLICES-1:0] win_valid,
    input logic [ `CVH_APB_DATA_W-1:0] ctrl,
    input logic [ `CVH_APB_DATA_W-1:0] scrub_rate,
    input logic [ `CVH_APB_DATA_W-1:0] mem_retry,
    input logic [ `CVH_APB_DATA_W-1:0] timeout,
    input logic [ `CVH_APB_DATA_W-1:0] inj_ctrl,
    input logic [ `CVH_APB_DATA_W-1:0] inj_interval,
    input logic [ `CVH_APB_DATA_W-1:0] inj_pos,
    input logic [ `CVH_APB_DATA_W-1:0] irq_enable_word,
    input logic [`CVH_ERR_CLASSES-1:0] irq_raw_reg,
    input logic [`CVH_ERR_CLASSES-1:0] irq_enable,
    input logic                        irq_error,
    input logic                        irq_timeout
);

  localparam CLASSES = `CVH_ERR_CLASSES;
  localparam [CLASSES-1:0] TIMEOUT_CLASSES = 1 << `CVH_ERR_CLASS_TIMEOUT;

  // Identification words from the parameters, field positions as in the table
  localparam [31:0] ID_EXPECTED = `CVH_ID_RESET;
  localparam SETS_LOG2 = $clog2(SF_SETS);
  localparam [31:0] ID_SIZES_EXPECTED = (MEM_READS << 24) | (VICTIMS << 16) | (TRACKERS << 8) |
      (SETS_LOG2 << 4) | `CVH_SLICES;

  wire [CLASSES-1:0] status = irq_raw_reg & irq_enable;

  wire id_access = s_apb_psel && s_apb_penable &&
      (s_apb_paddr == `CVH_REG_ID || s_apb_paddr == `CVH_REG_ID_SIZES);
  wire id_write = id_access && s_apb_pwrite;

  // The block clears ARM on its own, so ARM is left out
  wire [`CVH_APB_DATA_W-1:0] inj_ctrl_kept = inj_ctrl & ~(32'd1 << `CVH_INJ_CTRL_ARM);
  wire [`CVH_APB_DATA_W*8-1:0] settings = {
    ctrl, scrub_rate, mem_retry, timeout, inj_ctrl_kept, inj_interval, inj_pos, irq_enable_word
  };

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
  // Identification
  // ==========================================================================

  a_id_ready :
  assert property (id_access |-> s_apb_pready && !s_apb_pslverr)
  else $error("%m: identification access waited or failed");

  a_id_value :
  assert property (id_access && !s_apb_pwrite && s_apb_paddr == `CVH_REG_ID |->
      s_apb_prdata == ID_EXPECTED)
  else $error("%m: ID read %h", s_apb_prdata);

  a_id_sizes_value :
  assert property (id_access && !s_apb_pwrite && s_apb_paddr == `CVH_REG_ID_SIZES |->
      s_apb_prdata == ID_SIZES_EXPECTED)
  else $error("%m: ID_SIZES read %h", s_apb_prdata);

  // An error event may still set an IRQ_RAW bit in the same cycle
  a_id_write_ignored :
  assert property (id_write |=> $stable(settings) && ($past(irq_raw_reg) & ~irq_raw_reg) == '0)
  else $error("%m: write to an identification register changed a register");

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

bind cvh_regs cvh_regs_chk #(
    .SF_SETS  (SF_SETS),
    .MEM_READS(MEM_READS),
    .TRACKERS (TRACKERS),
    .VICTIMS  (VICTIMS)
) u_regs_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .s_apb_psel     (s_apb_psel),
    .s_apb_penable  (s_apb_penable),
    .s_apb_pwrite   (s_apb_pwrite),
    .s_apb_paddr    (s_apb_paddr),
    .s_apb_pwdata   (s_apb_pwdata),
    .s_apb_pstrb    (s_apb_pstrb),
    .s_apb_pprot    (s_apb_pprot),
    .s_apb_pready   (s_apb_pready),
    .s_apb_pslverr  (s_apb_pslverr),
    .s_apb_prdata   (s_apb_prdata),
    .window_start   (window_start),
    .win_valid      (win_valid),
    .ctrl           (ctrl_reg),
    .scrub_rate     (scrub_rate_reg),
    .mem_retry      (mem_retry_reg),
    .timeout        (timeout_reg),
    .inj_ctrl       (inj_ctrl_reg),
    .inj_interval   (inj_interval_reg),
    .inj_pos        (inj_pos_reg),
    .irq_enable_word(irq_enable_reg),
    .irq_raw_reg    (irq_raw_reg),
    .irq_enable     (irq_enable_reg[`CVH_ERR_CLASSES-1:0]),
    .irq_error      (irq_error),
    .irq_timeout    (irq_timeout)
);
