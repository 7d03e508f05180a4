// ============================================================================
// cvh_inject.v
// Error injection into one stored codeword
// ============================================================================
`include "cvh_defs.vh"
`include "cvh_regs.vh"

module cvh_inject #(
    parameter WORDS  = 12,
    parameter CODE_W = 73
) (
    input wire clk,
    input wire rst_n,

    // Controls; inj_arm is set only while this target of this slice is selected
    input wire                              inj_arm,
    input wire                              inj_double,
    input wire                              inj_repeat,
    input wire                              inj_random,
    input wire [`CVH_INJ_INTERVAL_N_W-1:0]  inj_interval,
    input wire [   `CVH_INJ_POS_BIT_W-1:0]  inj_bit,
    input wire [  `CVH_INJ_POS_WORD_W-1:0]  inj_word,

    // A row of the target is written this cycle
    input wire write_valid,

    // Flip to apply to the row written this cycle
    output wire              flip_valid,
    output wire [ WORDS-1:0] flip_word,
    output wire [CODE_W-1:0] flip_bits,

    // The single injection has been made
    output wire inj_done
);

  localparam COUNT_W = `CVH_INJ_INTERVAL_N_W;
  localparam BIT_W = `CVH_INJ_POS_BIT_W;
  localparam WORD_SEL_W = (WORDS > 1) ? $clog2(WORDS) : 1;
  localparam integer CODE_BITS = CODE_W;
  localparam [BIT_W-1:0] CODE_LAST = CODE_BITS[BIT_W-1:0];
  localparam [WORD_SEL_W:0] WORDS_WIDE = WORDS;

  // ==========================================================================
  // Write count and trigger
  // ==========================================================================

  reg  [COUNT_W-1:0] count_reg;
  reg                done_reg;

  // An interval of 0 acts as 1
  wire [COUNT_W-1:0] interval = (inj_interval == {COUNT_W{1'b0}}) ? {{(COUNT_W - 1) {1'b0}}, 1'b1}
                                                                   : inj_interval;
  wire               count_hit = (count_reg + {{(COUNT_W - 1) {1'b0}}, 1'b1}) >= interval;
  wire               fire = inj_arm && !done_reg && write_valid && (!inj_repeat || count_hit);

  always @(posedge clk) begin
    if (!rst_n || !inj_arm) begin
      count_reg <= {COUNT_W{1'b0}};
      done_reg  <= 1'b0;
    end else if (write_valid && !done_reg) begin
      if (fire) begin
        count_reg <= {COUNT_W{1'b0}};
        done_reg  <= !inj_repeat;
      end else begin
        count_reg <= count_reg + {{(COUNT_W - 1) {1'b0}}, 1'b1};
      end
    end
  end

  // ==========================================================================
  // Position
  // ==========================================================================

  // Free-running LFSR, x^16 + x^14 + x^13 + x^11 + 1
  reg [15:0] lfsr_reg;
  always @(posedge clk) begin
    if (!rst_n) begin
      lfsr_reg <= 16'hACE1;
    end else begin
      lfsr_reg <= {lfsr_reg[14:0], lfsr_reg[15] ^ lfsr_reg[13] ^ lfsr_reg[12] ^ lfsr_reg[10]};
    end
  end

  // One subtraction folds a draw into range, because the draw is below twice the range
  wire [     BIT_W-1:0] random_bit_raw = lfsr_reg[BIT_W-1:0];
  wire [     BIT_W-1:0] random_bit = (random_bit_raw >= CODE_LAST) ? random_bit_raw - CODE_LAST
                                                                   : random_bit_raw;
  wire [WORD_SEL_W-1:0] random_word_raw = lfsr_reg[8+:WORD_SEL_W];
  wire [  WORD_SEL_W:0] random_word_wide = ({1'b0, random_word_raw} >= WORDS_WIDE) ?
                                           {1'b0, random_word_raw} - WORDS_WIDE
                                         : {1'b0, random_word_raw};

  wire [     BIT_W-1:0] bit_sel = inj_random ? random_bit : inj_bit;

  // Bit BIT, and BIT + 1 for a double flip; a bit or word past the row flips nothing
  reg     [CODE_W-1:0] bits;
  reg     [ WORDS-1:0] words;
  integer              b;
  always @* begin
    for (b = 0; b < CODE_W; b = b + 1) begin
      bits[b] = (bit_sel == b[BIT_W-1:0]) ||
                (inj_double && (bit_sel + {{(BIT_W - 1) {1'b0}}, 1'b1} == b[BIT_W-1:0]));
    end
    for (b = 0; b < WORDS; b = b + 1) begin
      words[b] = inj_random ? (random_word_wide[WORD_SEL_W-1:0] == b[WORD_SEL_W-1:0])
                            : (inj_word == b[`CVH_INJ_POS_WORD_W-1:0]);
    end
  end

  wire unused_word_msb = random_word_wide[WORD_SEL_W];

  assign flip_valid = fire;
  assign flip_word  = words;
  assign flip_bits  = bits;
  // Registered, because the controls arrive from the top level and the
  // done pulse returns there in the same cycle otherwise
  reg inj_done_reg;
  always @(posedge clk) begin
    if (!rst_n) begin
      inj_done_reg <= 1'b0;
    end else begin
      inj_done_reg <= fire && !inj_repeat;
    end
  end

  assign inj_done   = inj_done_reg;

endmodule
