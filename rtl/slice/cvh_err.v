// ============================================================================
// cvh_err.v
// Error records and counters of one slice
// ============================================================================
`include "cvh_defs.vh"
`include "cvh_regs.vh"

module cvh_err (
    input wire clk,
    input wire rst_n,
    input wire init_done,

    // Error reports of the slice, one slot per source
    input wire [`CVH_ERR_SLOTS*`CVH_ERR_REP_W-1:0] err_reports,

    // Slice status
    input wire       status_recovering,
    input wire       status_poison_all,
    input wire [3:0] status_flt_used,

    // Register window
    input  wire                        win_valid,
    input  wire                        win_write,
    input  wire [`CVH_SLICE_OFS_W-1:0] win_offset,
    input  wire [ `CVH_APB_DATA_W-1:0] win_wdata,
    input  wire [                 3:0] win_wstrb,
    output wire [ `CVH_APB_DATA_W-1:0] win_rdata,

    // Classes with at least one error this cycle
    output wire [`CVH_ERR_CLASSES-1:0] err_event
);

  localparam LA_W = `CVH_LA_W;
  localparam DATA_W = `CVH_APB_DATA_W;
  localparam OFS_W = `CVH_SLICE_OFS_W;
  localparam CLASSES = `CVH_ERR_CLASSES;
  localparam CLASS_W = `CVH_ERR_CLASS_W;
  localparam STRIDE_SHIFT = $clog2(`CVH_REG_REC_INFO_STRIDE);
  localparam INDEX_W = OFS_W - STRIDE_SHIFT;
  localparam [OFS_W-1:0] RECORD_MASK = (1 << STRIDE_SHIFT) - 1;

  // ==========================================================================
  // Error sources
  // ==========================================================================

  localparam SOURCES = `CVH_ERR_SLOTS;
  localparam REP_W = `CVH_ERR_REP_W;
  localparam REP_COUNT_W = `CVH_ERR_REP_COUNT_W;
  localparam SUM_W = REP_COUNT_W + $clog2(SOURCES + 1);

  // REC_INFO image of a report, VALID and OVERFLOW clear
  // verilator lint_off UNUSEDSIGNAL
  function automatic [DATA_W-1:0] info_word;
    input [REP_W-1:0] report;
    begin
      info_word                           = {DATA_W{1'b0}};
      info_word[`CVH_REC_INFO_UNIT]       = report[`CVH_ERR_REP_UNIT];
      info_word[`CVH_REC_INFO_SYNDROME]   = report[`CVH_ERR_REP_SYNDROME];
      info_word[`CVH_REC_INFO_HTID]       = report[`CVH_ERR_REP_HTID];
      info_word[`CVH_REC_INFO_WAY]        = report[`CVH_ERR_REP_WAY];
      info_word[`CVH_REC_INFO_BEAT]       = report[`CVH_ERR_REP_BEAT];
      info_word[`CVH_REC_INFO_HTID_VALID] = report[`CVH_ERR_REP_HTID_VALID];
    end
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // Input registers. Only the valid bits are control state.
  reg [SOURCES-1:0] src_valid_reg;
  reg [SOURCES*REP_W-1:0] src_report_reg;

  integer i;
  always @(posedge clk) begin
    if (!rst_n) begin
      src_valid_reg <= {SOURCES{1'b0}};
    end else begin
      for (i = 0; i < SOURCES; i = i + 1) begin
        src_valid_reg[i] <= err_reports[i*REP_W+`CVH_ERR_REP_VALID];
      end
    end
  end

  always @(posedge clk) begin
    src_report_reg <= err_reports;
  end

  // Slots that can carry each class. A record selects among these few slots
  // only, which keeps the priority and count logic of each class small.
  function automatic [SOURCES-1:0] class_slots;
    input integer code;
    begin
      class_slots = {SOURCES{1'b0}};
      case (code)
        0: begin
          class_slots[`CVH_ERR_SLOT_SF_CORR]  = 1'b1;
          class_slots[`CVH_ERR_SLOT_SCR_CORR] = 1'b1;
        end
        1: begin
          class_slots[`CVH_ERR_SLOT_SF_UNCORR]  = 1'b1;
          class_slots[`CVH_ERR_SLOT_SCR_UNCORR] = 1'b1;
        end
        2: begin
          class_slots[`CVH_ERR_SLOT_LB_CORR] = 1'b1;
          class_slots[`CVH_ERR_SLOT_VD_CORR] = 1'b1;
        end
        3: begin
          class_slots[`CVH_ERR_SLOT_LB_UNCORR] = 1'b1;
          class_slots[`CVH_ERR_SLOT_VD_UNCORR] = 1'b1;
        end
        4: begin
          class_slots[`CVH_ERR_SLOT_MEM_READ]  = 1'b1;
          class_slots[`CVH_ERR_SLOT_MEM_WRITE] = 1'b1;
        end
        5: class_slots[`CVH_ERR_SLOT_MEM_READ] = 1'b1;
        6, 7: class_slots[`CVH_ERR_SLOT_MEM_WRITE] = 1'b1;
        8: begin
          class_slots[`CVH_ERR_SLOT_MEM_READ]  = 1'b1;
          class_slots[`CVH_ERR_SLOT_INGRESS]   = 1'b1;
          class_slots[`CVH_ERR_SLOT_RSP_SNOOP] = 1'b1;
          class_slots[`CVH_ERR_SLOT_RSP_TRK]   = 1'b1;
          class_slots[`CVH_ERR_SLOT_DAT]       = 1'b1;
          class_slots[`CVH_ERR_SLOT_RSP_VIC]   = 1'b1;
        end
        default: class_slots[`CVH_ERR_SLOT_TIMEOUT] = 1'b1;
      endcase
    end
  endfunction

  // ==========================================================================
  // Records and counters
  // ==========================================================================

  wire [DATA_W-1:0] write_bits = win_wdata & {
    {8{win_wstrb[3]}}, {8{win_wstrb[2]}}, {8{win_wstrb[1]}}, {8{win_wstrb[0]}}
  };
  wire win_write_now = win_valid && win_write;
  wire [OFS_W-1:0] record_offset = win_offset & RECORD_MASK;
  wire [INDEX_W-1:0] record_class = win_offset[OFS_W-1:STRIDE_SHIFT];

  wire [CLASSES*DATA_W-1:0] info_flat;
  wire [CLASSES*LA_W-1:0] la_flat;
  wire [CLASSES*DATA_W-1:0] count_flat;

  genvar c;
  generate
    for (c = 0; c < CLASSES; c = c + 1) begin : g_class
      localparam [CLASS_W-1:0] CODE = c;
      localparam [INDEX_W-1:0] INDEX = c;
      localparam [SOURCES-1:0] SLOTS = class_slots(c);

      reg     [SOURCES-1:0] hits;
      reg     [  SUM_W-1:0] hit_count;
      wire                  this_class = win_write_now && (record_class == INDEX);

      // First report of the class, lowest slot first, and the sum of counts
      reg     [ DATA_W-1:0] first_info;
      reg     [   LA_W-1:0] first_la;
      integer               s;
      always @* begin
        first_info = {DATA_W{1'b0}};
        first_la   = {LA_W{1'b0}};
        hit_count  = {SUM_W{1'b0}};
        for (s = SOURCES - 1; s >= 0; s = s - 1) begin
          hits[s] = SLOTS[s] && src_valid_reg[s] &&
                    (src_report_reg[s*REP_W+`CVH_ERR_REP_CLASS_LSB+:CLASS_W] == CODE);
          if (hits[s]) begin
            first_info = info_word(src_report_reg[s*REP_W+:REP_W]);
            first_la   = src_report_reg[s*REP_W+`CVH_ERR_REP_LA_LSB+:LA_W];
            hit_count  = hit_count +
                         {{(SUM_W - REP_COUNT_W) {1'b0}}, src_report_reg[s*REP_W+`CVH_ERR_REP_COUNT_LSB+:REP_COUNT_W]};
          end
        end
      end

      // Record. A new error in the cycle of the clear is kept as the first
      // error of the cleared record.
      reg [DATA_W-1:0] info_reg;
      reg [LA_W-1:0] la_reg;
      wire              info_clear = this_class && (record_offset == `CVH_REG_REC_INFO) &&
                                     write_bits[`CVH_REC_INFO_VALID];
      wire held = info_reg[`CVH_REC_INFO_VALID] && !info_clear;
      reg [DATA_W-1:0] new_info;

      always @* begin
        new_info                         = first_info;
        new_info[`CVH_REC_INFO_VALID]    = 1'b1;
        new_info[`CVH_REC_INFO_OVERFLOW] = (hit_count > 1);
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          info_reg <= `CVH_REC_INFO_RESET;
          la_reg   <= {LA_W{1'b0}};
        end else if (|hits) begin
          if (held) begin
            info_reg[`CVH_REC_INFO_OVERFLOW] <= 1'b1;
          end else begin
            info_reg <= new_info;
            la_reg   <= first_la;
          end
        end else if (info_clear) begin
          info_reg <= `CVH_REC_INFO_RESET;
          la_reg   <= {LA_W{1'b0}};
        end
      end

      // Counter. Any write with a strobe set clears it, and errors of the
      // same cycle are counted after the clear.
      reg [DATA_W-1:0] count_reg;
      wire count_clear = this_class && (record_offset == `CVH_REG_COUNT) && (|win_wstrb);
      wire [  DATA_W:0] count_sum = {1'b0, count_clear ? {DATA_W{1'b0}} : count_reg} +
                                    {{(DATA_W + 1 - SUM_W) {1'b0}}, hit_count};

      always @(posedge clk) begin
        if (!rst_n) begin
          count_reg <= `CVH_COUNT_RESET;
        end else if (count_sum[DATA_W]) begin
          count_reg <= {DATA_W{1'b1}};
        end else begin
          count_reg <= count_sum[DATA_W-1:0];
        end
      end

      assign info_flat[c*DATA_W+:DATA_W]  = info_reg;
      assign la_flat[c*LA_W+:LA_W]        = la_reg;
      assign count_flat[c*DATA_W+:DATA_W] = count_reg;
      assign err_event[c]                 = |hits;
    end
  endgenerate

  // ==========================================================================
  // Read data
  // ==========================================================================

  reg [DATA_W-1:0] slice_status;
  always @* begin
    slice_status                              = `CVH_SLICE_STATUS_RESET;
    slice_status[`CVH_SLICE_STATUS_INIT_DONE]  = init_done;
    slice_status[`CVH_SLICE_STATUS_RECOVERING] = status_recovering;
    slice_status[`CVH_SLICE_STATUS_POISON_ALL] = status_poison_all;
    slice_status[`CVH_SLICE_STATUS_FLT_USED]   = status_flt_used;
  end

  reg     [DATA_W-1:0] read_word;
  integer              r;
  always @* begin
    read_word = {DATA_W{1'b0}};
    if (win_offset == `CVH_REG_SLICE_STATUS) begin
      read_word = slice_status;
    end
    for (r = 0; r < CLASSES; r = r + 1) begin
      if (record_class == r[INDEX_W-1:0]) begin
        case (record_offset)
          `CVH_REG_REC_INFO:    read_word = info_flat[r*DATA_W+:DATA_W];
          `CVH_REG_REC_ADDR_LO: read_word = la_flat[r*LA_W+:DATA_W];
          `CVH_REG_REC_ADDR_HI: begin
            read_word                      = {DATA_W{1'b0}};
            read_word[`CVH_REC_ADDR_HI_LA] = la_flat[r*LA_W+DATA_W+:LA_W-DATA_W];
          end
          default:              read_word = count_flat[r*DATA_W+:DATA_W];
        endcase
      end
    end
  end

  reg [DATA_W-1:0] win_rdata_reg;
  always @(posedge clk) begin
    if (!rst_n) begin
      win_rdata_reg <= {DATA_W{1'b0}};
    end else if (win_valid && !win_write) begin
      win_rdata_reg <= read_word;
    end
  end

  assign win_rdata = win_rdata_reg;

  // verilator lint_off UNUSEDSIGNAL
  // VALID is the only writable bit of a record.
  wire unused_bits = &{1'b0, write_bits};
  // verilator lint_on UNUSEDSIGNAL

endmodule
