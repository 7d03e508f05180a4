// ============================================================================
// cvh_regs.v
// APB4 register block and interrupts
// ============================================================================
`include "cvh_defs.vh"
`include "cvh_regs.vh"

module cvh_regs #(
    parameter SF_SETS   = 8192,
    parameter MEM_READS = 48,
    parameter TRACKERS  = 64,
    parameter VICTIMS   = 64
) (
    input wire clk,
    input wire rst_n,

    // APB4 slave
    input  wire                       s_apb_psel,
    input  wire                       s_apb_penable,
    input  wire                       s_apb_pwrite,
    input  wire [`CVH_APB_ADDR_W-1:0] s_apb_paddr,
    input  wire [`CVH_APB_DATA_W-1:0] s_apb_pwdata,
    input  wire [                3:0] s_apb_pstrb,
    input  wire [                2:0] s_apb_pprot,
    output wire                       s_apb_pready,
    output wire [`CVH_APB_DATA_W-1:0] s_apb_prdata,
    output wire                       s_apb_pslverr,

    // Slice status and error events
    input wire [                 `CVH_SLICES-1:0] slice_init_done,
    input wire [`CVH_SLICES*`CVH_ERR_CLASSES-1:0] err_event,

    // Slice windows
    output wire [                `CVH_SLICES-1:0] win_valid,
    output wire                                   win_write,
    output wire [           `CVH_SLICE_OFS_W-1:0] win_offset,
    output wire [            `CVH_APB_DATA_W-1:0] win_wdata,
    output wire [                            3:0] win_wstrb,
    input  wire [`CVH_SLICES*`CVH_APB_DATA_W-1:0] win_rdata,

    // Controls
    output wire                              scrub_en,
    output wire                              timeout_en,
    output wire [`CVH_SCRUB_RATE_RATE_W-1:0] scrub_rate,
    output wire [`CVH_MEM_RETRY_COUNT_W-1:0] mem_retry,
    output wire [  `CVH_TIMEOUT_LIMIT_W-1:0] timeout_limit,
    output wire                              inj_arm,
    output wire [`CVH_INJ_CTRL_TARGET_W-1:0] inj_target,
    output wire                              inj_double,
    output wire                              inj_repeat,
    output wire                              inj_random,
    output wire [`CVH_INJ_CTRL_SLICES_W-1:0] inj_slices,
    output wire [ `CVH_INJ_INTERVAL_N_W-1:0] inj_interval,
    output wire [    `CVH_INJ_POS_BIT_W-1:0] inj_bit,
    output wire [   `CVH_INJ_POS_WORD_W-1:0] inj_word,
    input  wire                              inj_done,

    // Interrupts
    output wire irq_error,
    output wire irq_timeout
);

  localparam ADDR_W = `CVH_APB_ADDR_W;
  localparam DATA_W = `CVH_APB_DATA_W;
  localparam SLICES = `CVH_SLICES;
  localparam SLICE_W = `CVH_SLICE_W;
  localparam CLASSES = `CVH_ERR_CLASSES;
  localparam OFS_W = `CVH_SLICE_OFS_W;

  localparam [ADDR_W-1:0] WINDOW_BASE = `CVH_SLICE_BASE;
  localparam [ADDR_W-1:0] WINDOW_END = `CVH_SLICE_BASE + `CVH_SLICE_COUNT * `CVH_SLICE_STRIDE;
  localparam [OFS_W-1:0] RECORDS_END = `CVH_REG_REC_INFO_COUNT * `CVH_REG_REC_INFO_STRIDE;
  localparam [CLASSES-1:0] TIMEOUT_CLASSES = 1 << `CVH_ERR_CLASS_TIMEOUT;

  // Writable bits
  localparam [DATA_W-1:0] CTRL_RW = `CVH_CTRL_RW;
  localparam [DATA_W-1:0] SCRUB_RATE_RW = `CVH_SCRUB_RATE_RW;
  localparam [DATA_W-1:0] MEM_RETRY_RW = `CVH_MEM_RETRY_RW;
  localparam [DATA_W-1:0] TIMEOUT_RW = `CVH_TIMEOUT_RW;
  localparam [DATA_W-1:0] INJ_CTRL_RW = `CVH_INJ_CTRL_RW;
  localparam [DATA_W-1:0] INJ_INTERVAL_RW = `CVH_INJ_INTERVAL_RW;
  localparam [DATA_W-1:0] INJ_POS_RW = `CVH_INJ_POS_RW;
  localparam [DATA_W-1:0] IRQ_ENABLE_RW = `CVH_IRQ_ENABLE_RW;

  // Identification
  localparam SETS_LOG2 = $clog2(SF_SETS);
  localparam [DATA_W-1:0] ID_WORD = `CVH_ID_RESET;
  localparam [DATA_W-1:0] ID_SIZES_WORD = `CVH_ID_SIZES_FIXED |
      (SETS_LOG2 << `CVH_ID_SIZES_SETS_LOG2_LSB) |
      (TRACKERS << `CVH_ID_SIZES_TRACKERS_LSB) |
      (VICTIMS << `CVH_ID_SIZES_VICTIMS_LSB) |
      (MEM_READS << `CVH_ID_SIZES_MEM_READS_LSB);

  // ==========================================================================
  // Address decode
  // ==========================================================================

  wire access = s_apb_psel && s_apb_penable;
  wire aligned = (s_apb_paddr[1:0] == 2'b00);
  wire [ADDR_W-1:0] window_addr = s_apb_paddr - WINDOW_BASE;
  wire [SLICE_W-1:0] addr_slice = window_addr[OFS_W+:SLICE_W];
  wire [OFS_W-1:0] addr_offset = window_addr[OFS_W-1:0];

  wire in_window = (s_apb_paddr >= WINDOW_BASE) && (s_apb_paddr < WINDOW_END);
  wire offset_mapped = (addr_offset < RECORDS_END) || (addr_offset == `CVH_REG_SLICE_STATUS);
  wire window_hit = aligned && in_window && offset_mapped;

  reg global_hit;
  reg [DATA_W-1:0] global_rdata;

  wire [DATA_W-1:0] byte_mask = {
    {8{s_apb_pstrb[3]}}, {8{s_apb_pstrb[2]}}, {8{s_apb_pstrb[1]}}, {8{s_apb_pstrb[0]}}
  };
  wire [DATA_W-1:0] write_bits = s_apb_pwdata & byte_mask;
  wire global_write = access && s_apb_pwrite && global_hit;

  // ==========================================================================
  // Global registers
  // ==========================================================================

  reg [DATA_W-1:0] ctrl_reg;
  reg [DATA_W-1:0] scrub_rate_reg;
  reg [DATA_W-1:0] mem_retry_reg;
  reg [DATA_W-1:0] timeout_reg;
  reg [DATA_W-1:0] inj_ctrl_reg;
  reg [DATA_W-1:0] inj_interval_reg;
  reg [DATA_W-1:0] inj_pos_reg;
  reg [DATA_W-1:0] irq_enable_reg;
  reg [CLASSES-1:0] irq_raw_reg;
  reg irq_error_reg;
  reg irq_timeout_reg;

  function automatic [DATA_W-1:0] merge;
    input [DATA_W-1:0] old;
    input [DATA_W-1:0] data;
    input [DATA_W-1:0] mask;
    begin
      merge = (old & ~mask) | (data & mask);
    end
  endfunction

  wire                  write_ctrl = global_write && (s_apb_paddr == `CVH_REG_CTRL);
  wire                  write_scrub_rate = global_write && (s_apb_paddr == `CVH_REG_SCRUB_RATE);
  wire                  write_mem_retry = global_write && (s_apb_paddr == `CVH_REG_MEM_RETRY);
  wire                  write_timeout = global_write && (s_apb_paddr == `CVH_REG_TIMEOUT);
  wire                  write_inj_ctrl = global_write && (s_apb_paddr == `CVH_REG_INJ_CTRL);
  wire                  write_inj_interval = global_write && (s_apb_paddr == `CVH_REG_INJ_INTERVAL);
  wire                  write_inj_pos = global_write && (s_apb_paddr == `CVH_REG_INJ_POS);
  wire                  write_irq_status = global_write && (s_apb_paddr == `CVH_REG_IRQ_STATUS);
  wire                  write_irq_enable = global_write && (s_apb_paddr == `CVH_REG_IRQ_ENABLE);

  // Error events from all slices
  reg     [CLASSES-1:0] event_any;
  integer               k;
  always @* begin
    event_any = {CLASSES{1'b0}};
    for (k = 0; k < SLICES; k = k + 1) begin
      event_any = event_any | err_event[k*CLASSES+:CLASSES];
    end
  end

  // An event in the cycle of a W1C write sets its bit again, so that the
  // error is not lost.
  wire [CLASSES-1:0] status_clear = write_irq_status ? write_bits[CLASSES-1:0] : {CLASSES{1'b0}};
  wire [CLASSES-1:0] irq_raw_next = (irq_raw_reg & ~status_clear) | event_any;
  wire [DATA_W-1:0] irq_enable_next = write_irq_enable ? merge(
      irq_enable_reg, s_apb_pwdata, byte_mask & IRQ_ENABLE_RW
  ) : irq_enable_reg;
  wire [CLASSES-1:0] irq_status_next = irq_raw_next & irq_enable_next[CLASSES-1:0];

  // The block clears ARM once injection has finished, unless software writes
  // INJ_CTRL in the same cycle.
  reg [DATA_W-1:0] inj_ctrl_next;
  always @* begin
    inj_ctrl_next = inj_ctrl_reg;
    if (inj_done) begin
      inj_ctrl_next[`CVH_INJ_CTRL_ARM] = 1'b0;
    end
    if (write_inj_ctrl) begin
      inj_ctrl_next = merge(inj_ctrl_reg, s_apb_pwdata, byte_mask & INJ_CTRL_RW);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      ctrl_reg         <= `CVH_CTRL_RESET;
      scrub_rate_reg   <= `CVH_SCRUB_RATE_RESET;
      mem_retry_reg    <= `CVH_MEM_RETRY_RESET;
      timeout_reg      <= `CVH_TIMEOUT_RESET;
      inj_ctrl_reg     <= `CVH_INJ_CTRL_RESET;
      inj_interval_reg <= `CVH_INJ_INTERVAL_RESET;
      inj_pos_reg      <= `CVH_INJ_POS_RESET;
      irq_enable_reg   <= `CVH_IRQ_ENABLE_RESET;
      irq_raw_reg      <= {CLASSES{1'b0}};
      irq_error_reg    <= 1'b0;
      irq_timeout_reg  <= 1'b0;
    end else begin
      if (write_ctrl) begin
        ctrl_reg <= merge(ctrl_reg, s_apb_pwdata, byte_mask & CTRL_RW);
      end
      if (write_scrub_rate) begin
        scrub_rate_reg <= merge(scrub_rate_reg, s_apb_pwdata, byte_mask & SCRUB_RATE_RW);
      end
      if (write_mem_retry) begin
        mem_retry_reg <= merge(mem_retry_reg, s_apb_pwdata, byte_mask & MEM_RETRY_RW);
      end
      if (write_timeout) begin
        timeout_reg <= merge(timeout_reg, s_apb_pwdata, byte_mask & TIMEOUT_RW);
      end
      if (write_inj_interval) begin
        inj_interval_reg <= merge(inj_interval_reg, s_apb_pwdata, byte_mask & INJ_INTERVAL_RW);
      end
      if (write_inj_pos) begin
        inj_pos_reg <= merge(inj_pos_reg, s_apb_pwdata, byte_mask & INJ_POS_RW);
      end
      inj_ctrl_reg    <= inj_ctrl_next;
      irq_enable_reg  <= irq_enable_next;
      irq_raw_reg     <= irq_raw_next;
      irq_error_reg   <= |(irq_status_next & ~TIMEOUT_CLASSES);
      irq_timeout_reg <= |(irq_status_next & TIMEOUT_CLASSES);
    end
  end

  // Global read data
  wire [DATA_W-1:0] irq_status = {{(DATA_W - CLASSES) {1'b0}}, irq_raw_reg} & irq_enable_reg;
  wire [DATA_W-1:0] irq_raw = {{(DATA_W - CLASSES) {1'b0}}, irq_raw_reg};
  // The slices' init done flags are registered here, because the slice may
  // drive them late in the cycle and the read data leaves in the same cycle
  reg  [SLICES-1:0] init_done_reg;
  reg  [DATA_W-1:0] init_status;
  always @* begin
    init_status                              = {DATA_W{1'b0}};
    init_status[`CVH_INIT_STATUS_SLICE_DONE] = init_done_reg;
    init_status[`CVH_INIT_STATUS_DONE]       = &init_done_reg;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      init_done_reg <= {SLICES{1'b0}};
    end else begin
      init_done_reg <= slice_init_done;
    end
  end

  always @* begin
    global_hit = 1'b1;
    case (s_apb_paddr)
      `CVH_REG_CTRL:         global_rdata = ctrl_reg;
      `CVH_REG_SCRUB_RATE:   global_rdata = scrub_rate_reg;
      `CVH_REG_MEM_RETRY:    global_rdata = mem_retry_reg;
      `CVH_REG_TIMEOUT:      global_rdata = timeout_reg;
      `CVH_REG_INJ_CTRL:     global_rdata = inj_ctrl_reg;
      `CVH_REG_INJ_INTERVAL: global_rdata = inj_interval_reg;
      `CVH_REG_INJ_POS:      global_rdata = inj_pos_reg;
      `CVH_REG_IRQ_STATUS:   global_rdata = irq_status;
      `CVH_REG_IRQ_ENABLE:   global_rdata = irq_enable_reg;
      `CVH_REG_IRQ_RAW:      global_rdata = irq_raw;
      `CVH_REG_INIT_STATUS:  global_rdata = init_status;
      `CVH_REG_ID:           global_rdata = ID_WORD;
      `CVH_REG_ID_SIZES:     global_rdata = ID_SIZES_WORD;
      default: begin
        global_hit   = 1'b0;
        global_rdata = {DATA_W{1'b0}};
      end
    endcase
  end

  // ==========================================================================
  // Slice windows
  // ==========================================================================

  // A window access is issued once the slice has initialized, which may be
  // as early as the setup phase. The slice registers its read data and the
  // slice mux is registered here, so a read completes after two wait states.
  reg                window_busy_reg;
  reg  [ SLICES-1:0] win_valid_reg;
  reg                win_write_reg;
  reg  [  OFS_W-1:0] win_offset_reg;
  reg  [ DATA_W-1:0] win_wdata_reg;
  reg  [        3:0] win_wstrb_reg;
  reg  [SLICE_W-1:0] win_slice_reg;
  reg                window_stage_reg;
  reg                window_done_reg;
  reg  [ DATA_W-1:0] window_rdata_reg;

  wire               slice_ready = init_done_reg[addr_slice];
  wire               window_start = s_apb_psel && window_hit && slice_ready && !window_busy_reg;
  wire               window_end = access && window_hit && window_done_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      window_busy_reg  <= 1'b0;
      win_valid_reg    <= {SLICES{1'b0}};
      window_stage_reg <= 1'b0;
      window_done_reg  <= 1'b0;
      window_rdata_reg <= {DATA_W{1'b0}};
    end else begin
      win_valid_reg    <= window_start ? ({{(SLICES - 1) {1'b0}}, 1'b1} << addr_slice) :
                                         {SLICES{1'b0}};
      window_stage_reg <= |win_valid_reg;
      if (window_start) begin
        window_busy_reg <= 1'b1;
      end else if (window_end) begin
        window_busy_reg <= 1'b0;
      end
      if (window_end) begin
        window_done_reg <= 1'b0;
      end else if (window_stage_reg) begin
        window_done_reg <= 1'b1;
      end
      if (window_stage_reg) begin
        window_rdata_reg <= win_rdata[win_slice_reg*DATA_W+:DATA_W];
      end
    end
  end

  // Request fields, read only while win_valid_reg is set
  always @(posedge clk) begin
    if (window_start) begin
      win_write_reg  <= s_apb_pwrite;
      win_offset_reg <= addr_offset;
      win_wdata_reg  <= s_apb_pwdata;
      win_wstrb_reg  <= s_apb_pstrb;
      win_slice_reg  <= addr_slice;
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================

  // pready follows rst_n directly, so that a global register answers in the
  // first cycle after reset.
  wire transfer_error = !global_hit && !window_hit;

  assign s_apb_pready  = rst_n && access && (!window_hit || window_done_reg);
  assign s_apb_pslverr = s_apb_pready && transfer_error;
  assign s_apb_prdata  = window_hit ? window_rdata_reg : global_rdata;

  assign win_valid     = win_valid_reg;
  assign win_write     = win_write_reg;
  assign win_offset    = win_offset_reg;
  assign win_wdata     = win_wdata_reg;
  assign win_wstrb     = win_wstrb_reg;

  assign scrub_en      = ctrl_reg[`CVH_CTRL_SCRUB_EN];
  assign timeout_en    = ctrl_reg[`CVH_CTRL_TIMEOUT_EN];
  assign scrub_rate    = scrub_rate_reg[`CVH_SCRUB_RATE_RATE];
  assign mem_retry     = mem_retry_reg[`CVH_MEM_RETRY_COUNT];
  assign timeout_limit = timeout_reg[`CVH_TIMEOUT_LIMIT];
  assign inj_arm       = inj_ctrl_reg[`CVH_INJ_CTRL_ARM];
  assign inj_target    = inj_ctrl_reg[`CVH_INJ_CTRL_TARGET];
  assign inj_double    = inj_ctrl_reg[`CVH_INJ_CTRL_DOUBLE];
  assign inj_repeat    = inj_ctrl_reg[`CVH_INJ_CTRL_REPEAT];
  assign inj_random    = inj_ctrl_reg[`CVH_INJ_CTRL_RANDOM];
  assign inj_slices    = inj_ctrl_reg[`CVH_INJ_CTRL_SLICES];
  assign inj_interval  = inj_interval_reg[`CVH_INJ_INTERVAL_N];
  assign inj_bit       = inj_pos_reg[`CVH_INJ_POS_BIT];
  assign inj_word      = inj_pos_reg[`CVH_INJ_POS_WORD];

  assign irq_error     = irq_error_reg;
  assign irq_timeout   = irq_timeout_reg;

  // verilator lint_off UNUSEDSIGNAL
  // PPROT is ignored. Only the low bits of the window address and of the
  // IRQ_STATUS write data are used.
  wire unused_bits = &{1'b0, s_apb_pprot, window_addr, write_bits};
  // verilator lint_on UNUSEDSIGNAL

endmodule
