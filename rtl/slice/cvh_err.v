// ============================================================================
// cvh_err.v
// Error records and counters of one slice
// ============================================================================
`include "cvh_defs.vh"
`include "cvh_regs.vh"

module cvh_err #(
    parameter SF_SETS = 8192
) (
    input wire clk,
    input wire rst_n,
    input wire init_done,

    // Error pulses of the slice
    input wire                       err_sf_corr_valid,
    input wire                       err_sf_uncorr_valid,
    input wire [$clog2(SF_SETS)-1:0] err_sf_set,
    input wire                       err_lb_corr_valid,
    input wire                       err_lb_uncorr_valid,
    input wire                       err_vd_corr_valid,
    input wire                       err_vd_uncorr_valid,
    input wire                       err_ingress_proto_valid,
    input wire                       err_tracker_proto_valid,
    input wire                       err_snoop_proto_valid,
    input wire                       err_victim_proto_valid,
    input wire                       err_victim_write_valid,
    input wire                       err_timeout_valid,
    input wire [     `CVH_TRK_W-1:0] err_timeout_trk,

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

  localparam SET_W = $clog2(SF_SETS);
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

  localparam SOURCES = 12;
  localparam COUNT_W = $clog2(SOURCES + 1);

  localparam SRC_SF_CORR = 0;
  localparam SRC_SF_UNCORR = 1;
  localparam SRC_LB_CORR = 2;
  localparam SRC_VD_CORR = 3;
  localparam SRC_LB_UNCORR = 4;
  localparam SRC_VD_UNCORR = 5;
  localparam SRC_VICTIM_WRITE = 6;
  localparam SRC_INGRESS_PROTO = 7;
  localparam SRC_TRACKER_PROTO = 8;
  localparam SRC_SNOOP_PROTO = 9;
  localparam SRC_VICTIM_PROTO = 10;
  localparam SRC_TIMEOUT = 11;

  // Class of each source, lowest source in the low bits
  localparam [SOURCES*CLASS_W-1:0] SRC_CLASS = {
    `CVH_ERR_CLASS_TIMEOUT,
    `CVH_ERR_CLASS_PROTO,
    `CVH_ERR_CLASS_PROTO,
    `CVH_ERR_CLASS_PROTO,
    `CVH_ERR_CLASS_PROTO,
    `CVH_ERR_CLASS_MEM_WR_FAIL,
    `CVH_ERR_CLASS_DB_UNCORR,
    `CVH_ERR_CLASS_DB_UNCORR,
    `CVH_ERR_CLASS_DB_CORR,
    `CVH_ERR_CLASS_DB_CORR,
    `CVH_ERR_CLASS_SF_UNCORR,
    `CVH_ERR_CLASS_SF_CORR
  };

  function automatic [SOURCES-1:0] class_sources;
    input [CLASS_W-1:0] code;
    integer s;
    begin
      class_sources = {SOURCES{1'b0}};
      for (s = 0; s < SOURCES; s = s + 1) begin
        class_sources[s] = (SRC_CLASS[s*CLASS_W+:CLASS_W] == code);
      end
    end
  endfunction

  function automatic [COUNT_W-1:0] count_ones;
    input [SOURCES-1:0] bits;
    integer s;
    begin
      count_ones = {COUNT_W{1'b0}};
      for (s = 0; s < SOURCES; s = s + 1) begin
        count_ones = count_ones + {{(COUNT_W - 1) {1'b0}}, bits[s]};
      end
    end
  endfunction

  // REC_INFO image of a record, VALID and OVERFLOW clear
  function automatic [DATA_W-1:0] info_word;
    input [`CVH_REC_INFO_UNIT_W-1:0] unit;
    input [`CVH_REC_INFO_SYNDROME_W-1:0] syndrome;
    input [`CVH_REC_INFO_HTID_W-1:0] htid;
    input htid_valid;
    begin
      info_word                           = {DATA_W{1'b0}};
      info_word[`CVH_REC_INFO_UNIT]       = unit;
      info_word[`CVH_REC_INFO_SYNDROME]   = syndrome;
      info_word[`CVH_REC_INFO_HTID]       = htid;
      info_word[`CVH_REC_INFO_HTID_VALID] = htid_valid;
    end
  endfunction

  // Input registers
  reg [SOURCES-1:0] src_valid_reg;
  reg [SET_W-1:0] sf_set_reg;
  reg [`CVH_TRK_W-1:0] timeout_trk_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      src_valid_reg <= {SOURCES{1'b0}};
    end else begin
      src_valid_reg[SRC_SF_CORR]       <= err_sf_corr_valid;
      src_valid_reg[SRC_SF_UNCORR]     <= err_sf_uncorr_valid;
      src_valid_reg[SRC_LB_CORR]       <= err_lb_corr_valid;
      src_valid_reg[SRC_VD_CORR]       <= err_vd_corr_valid;
      src_valid_reg[SRC_LB_UNCORR]     <= err_lb_uncorr_valid;
      src_valid_reg[SRC_VD_UNCORR]     <= err_vd_uncorr_valid;
      src_valid_reg[SRC_VICTIM_WRITE]  <= err_victim_write_valid;
      src_valid_reg[SRC_INGRESS_PROTO] <= err_ingress_proto_valid;
      src_valid_reg[SRC_TRACKER_PROTO] <= err_tracker_proto_valid;
      src_valid_reg[SRC_SNOOP_PROTO]   <= err_snoop_proto_valid;
      src_valid_reg[SRC_VICTIM_PROTO]  <= err_victim_proto_valid;
      src_valid_reg[SRC_TIMEOUT]       <= err_timeout_valid;
    end
  end

  always @(posedge clk) begin
    sf_set_reg      <= err_sf_set;
    timeout_trk_reg <= err_timeout_trk;
  end

  // Records of the sources. Only the snoop-filter set and the timed-out
  // tracker reach this unit, so every other field is zero.
  wire [LA_W-1:0] sf_la = {
    {(LA_W - SET_W - `CVH_SLICE_W) {1'b0}}, sf_set_reg, {`CVH_SLICE_W{1'b0}}
  };
  wire [`CVH_HTID_W-1:0] timeout_htid = {`CVH_HTID_TRK, timeout_trk_reg};

  reg [SOURCES*DATA_W-1:0] src_info;
  reg [SOURCES*LA_W-1:0] src_la;

  always @* begin
    src_la = {(SOURCES * LA_W) {1'b0}};
    src_la[SRC_SF_CORR*LA_W+:LA_W] = sf_la;
    src_la[SRC_SF_UNCORR*LA_W+:LA_W] = sf_la;

    src_info[SRC_SF_CORR*DATA_W+:DATA_W] = info_word(`CVH_ERR_UNIT_SF_PASS, 8'd0, 7'd0, 1'b0);
    src_info[SRC_SF_UNCORR*DATA_W+:DATA_W] = info_word(`CVH_ERR_UNIT_SF_PASS, 8'd0, 7'd0, 1'b0);
    src_info[SRC_LB_CORR*DATA_W+:DATA_W] = info_word(`CVH_ERR_UNIT_LINE_BUFFER, 8'd0, 7'd0, 1'b0);
    src_info[SRC_VD_CORR*DATA_W+:DATA_W] = info_word(`CVH_ERR_UNIT_VICTIM_DATA, 8'd0, 7'd0, 1'b0);
    src_info[SRC_LB_UNCORR*DATA_W+:DATA_W] = info_word(`CVH_ERR_UNIT_LINE_BUFFER, 8'd0, 7'd0, 1'b0);
    src_info[SRC_VD_UNCORR*DATA_W+:DATA_W] = info_word(`CVH_ERR_UNIT_VICTIM_DATA, 8'd0, 7'd0, 1'b0);
    src_info[SRC_VICTIM_WRITE*DATA_W+:DATA_W] =
        info_word(`CVH_ERR_UNIT_MEM_WRITE, 8'd0, 7'd0, 1'b0);
    src_info[SRC_INGRESS_PROTO*DATA_W+:DATA_W] = info_word(`CVH_ERR_UNIT_INGRESS, 8'd0, 7'd0, 1'b0);
    src_info[SRC_TRACKER_PROTO*DATA_W+:DATA_W] =
        info_word(`CVH_ERR_UNIT_RSP_INTAKE, 8'd0, 7'd0, 1'b0);
    src_info[SRC_SNOOP_PROTO*DATA_W+:DATA_W] =
        info_word(`CVH_ERR_UNIT_RSP_INTAKE, 8'd0, 7'd0, 1'b0);
    src_info[SRC_VICTIM_PROTO*DATA_W+:DATA_W] =
        info_word(`CVH_ERR_UNIT_DAT_INTAKE, 8'd0, 7'd0, 1'b0);
    src_info[SRC_TIMEOUT*DATA_W+:DATA_W] =
        info_word(`CVH_ERR_UNIT_TRACKER, 8'd0, timeout_htid, 1'b1);
  end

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
      localparam [SOURCES-1:0] MASK = class_sources(CODE);

      wire    [SOURCES-1:0] hits = src_valid_reg & MASK;
      wire    [COUNT_W-1:0] hit_count = count_ones(hits);
      wire                  this_class = win_write_now && (record_class == INDEX);

      // First source of the class, lowest index first
      reg     [ DATA_W-1:0] first_info;
      reg     [   LA_W-1:0] first_la;
      integer               s;
      always @* begin
        first_info = {DATA_W{1'b0}};
        first_la   = {LA_W{1'b0}};
        for (s = SOURCES - 1; s >= 0; s = s - 1) begin
          if (hits[s]) begin
            first_info = src_info[s*DATA_W+:DATA_W];
            first_la   = src_la[s*LA_W+:LA_W];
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
                                    {{(DATA_W + 1 - COUNT_W) {1'b0}}, hit_count};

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
    slice_status[`CVH_SLICE_STATUS_INIT_DONE] = init_done;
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
