// ============================================================================
// cvh_atomic.v
// Far atomic ALU, two pipeline stages
// ============================================================================
`include "cvh_defs.vh"

module cvh_atomic (
    input wire clk,
    input wire rst_n,

    // Operation on the aligned 64-bit word that holds the operand
    input wire                   in_valid,
    input wire [           63:0] in_word,
    input wire                   in_upper,
    input wire                   in_size,
    input wire [`CVH_ATOP_W-1:0] in_atop,
    input wire [           63:0] in_operand,
    input wire [           63:0] in_compare,
    input wire                   in_poison,

    // Result two cycles later
    output wire [63:0] out_word,
    output wire [63:0] out_old
);

  // ==========================================================================
  // Stage 1: operand alignment
  // ==========================================================================

  wire        wide = (in_size == `CVH_ATSIZE_64);
  wire [31:0] old_half = in_upper ? in_word[63:32] : in_word[31:0];
  wire        is_signed = (in_atop == `CVH_ATOP_SMIN) || (in_atop == `CVH_ATOP_SMAX);
  wire        old_sign = is_signed && old_half[31];
  wire        opd_sign = is_signed && in_operand[31];

  wire [63:0] old_value = wide ? in_word : {32'd0, old_half};
  wire [63:0] old_ext = wide ? in_word : {{32{old_sign}}, old_half};
  wire [63:0] opd_ext = wide ? in_operand : {{32{opd_sign}}, in_operand[31:0]};
  wire [63:0] cmp_ext = wide ? in_compare : {32'd0, in_compare[31:0]};

  reg         s1_valid_reg;
  reg  [63:0] s1_word_reg;
  reg         s1_upper_reg;
  reg         s1_wide_reg;
  reg  [ 2:0] s1_atop_reg;
  reg         s1_poison_reg;
  reg  [63:0] s1_old_reg;
  reg  [63:0] s1_old_key_reg;
  reg  [63:0] s1_opd_reg;
  reg  [63:0] s1_opd_key_reg;
  reg  [63:0] s1_cmp_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      s1_valid_reg <= 1'b0;
    end else begin
      s1_valid_reg <= in_valid;
    end
  end

  // Signed order becomes unsigned order once the sign bits are flipped
  always @(posedge clk) begin
    if (in_valid) begin
      s1_word_reg    <= in_word;
      s1_upper_reg   <= in_upper;
      s1_wide_reg    <= wide;
      s1_atop_reg    <= in_atop;
      s1_poison_reg  <= in_poison;
      s1_old_reg     <= old_value;
      s1_old_key_reg <= {old_ext[63] ^ is_signed, old_ext[62:0]};
      s1_opd_reg     <= opd_ext;
      s1_opd_key_reg <= {opd_ext[63] ^ is_signed, opd_ext[62:0]};
      s1_cmp_reg     <= cmp_ext;
    end
  end

  // ==========================================================================
  // Stage 2: add, compare, select and insert
  // ==========================================================================

  wire [63:0] sum = s1_old_reg + s1_opd_reg;
  wire        old_below = s1_old_key_reg < s1_opd_key_reg;
  wire        cas_hit = (s1_old_reg == s1_cmp_reg);
  reg  [63:0] result;

  always @* begin
    case (s1_atop_reg)
      `CVH_ATOP_SWAP:                  result = s1_opd_reg;
      `CVH_ATOP_ADD:                   result = sum;
      `CVH_ATOP_SMIN, `CVH_ATOP_UMIN:  result = old_below ? s1_old_reg : s1_opd_reg;
      `CVH_ATOP_SMAX, `CVH_ATOP_UMAX:  result = old_below ? s1_opd_reg : s1_old_reg;
      `CVH_ATOP_CAS:                   result = cas_hit ? s1_opd_reg : s1_old_reg;
      default:                         result = s1_old_reg;
    endcase
  end

  // A poisoned operand beat leaves the word as it was
  reg  [63:0] new_word;

  always @* begin
    if (s1_poison_reg) begin
      new_word = s1_word_reg;
    end else if (s1_wide_reg) begin
      new_word = result;
    end else if (s1_upper_reg) begin
      new_word = {result[31:0], s1_word_reg[31:0]};
    end else begin
      new_word = {s1_word_reg[63:32], result[31:0]};
    end
  end

  reg [63:0] s2_word_reg;
  reg [63:0] s2_old_reg;

  always @(posedge clk) begin
    if (s1_valid_reg) begin
      s2_word_reg <= new_word;
      s2_old_reg  <= s1_old_reg;
    end
  end

  assign out_word = s2_word_reg;
  assign out_old  = s2_old_reg;

endmodule
