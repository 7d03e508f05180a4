// ============================================================================
// cvh_databuf.v
// Line buffer and victim data RAMs with SECDED
// ============================================================================
`include "cvh_defs.vh"
`include "cvh_regs.vh"

module cvh_databuf #(
    parameter LINE_BUFS = 64,
    parameter VICTIMS   = 64
) (
    input  wire                          clk,
    input  wire                          rst_n,
    // Injection controls; each arm is set only while its target is selected
    input  wire                              lb_inj_arm,
    input  wire                              vd_inj_arm,
    input  wire                              inj_double,
    input  wire                              inj_repeat,
    input  wire                              inj_random,
    input  wire [ `CVH_INJ_INTERVAL_N_W-1:0] inj_interval,
    input  wire [    `CVH_INJ_POS_BIT_W-1:0] inj_bit,
    input  wire [   `CVH_INJ_POS_WORD_W-1:0] inj_word,
    output wire                              lb_inj_done,
    output wire                              vd_inj_done,
    // Line buffer write
    input  wire                          lb_wr_valid,
    input  wire [$clog2(2*LINE_BUFS)-1:0] lb_wr_row,
    input  wire [       `CVH_DATA_W-1:0] lb_wr_data,
    input  wire                          lb_wr_poison,
    // Line buffer read
    input  wire                          lb_rd_valid,
    input  wire [$clog2(2*LINE_BUFS)-1:0] lb_rd_row,
    output wire                          lb_rd_data_valid,
    output wire [       `CVH_DATA_W-1:0] lb_rd_data,
    output wire                          lb_rd_poison,
    output wire                          lb_rd_corr,
    output wire                          lb_rd_uncorr,
    output wire [$clog2(2*LINE_BUFS)-1:0] lb_rd_err_row,
    output wire [                   1:0] lb_rd_err_word,
    output wire [                   7:0] lb_rd_err_syndrome,
    // Victim data write
    input  wire                          vd_wr_valid,
    input  wire [ $clog2(2*VICTIMS)-1:0] vd_wr_row,
    input  wire [       `CVH_DATA_W-1:0] vd_wr_data,
    input  wire                          vd_wr_poison,
    // Victim data read
    input  wire                          vd_rd_valid,
    input  wire [ $clog2(2*VICTIMS)-1:0] vd_rd_row,
    output wire                          vd_rd_data_valid,
    output wire [       `CVH_DATA_W-1:0] vd_rd_data,
    output wire                          vd_rd_poison,
    output wire                          vd_rd_corr,
    output wire                          vd_rd_uncorr,
    output wire [ $clog2(2*VICTIMS)-1:0] vd_rd_err_row,
    output wire [                   1:0] vd_rd_err_word,
    output wire [                   7:0] vd_rd_err_syndrome,
    // Line buffer read for the copy into a victim entry; the caller keeps the
    // CompData sender off the port, and the data returns on lb_rd_*
    input  wire                          cp_rd_valid,
    input  wire [$clog2(2*LINE_BUFS)-1:0] cp_rd_row,
    output wire                          cp_rd_data_valid,
    // Victim data write of a copied line, used only while vd_wr_valid is low
    input  wire                          cp_wr_valid,
    input  wire [ $clog2(2*VICTIMS)-1:0] cp_wr_row,
    input  wire [       `CVH_DATA_W-1:0] cp_wr_data,
    input  wire                          cp_wr_poison
);

  `include "cvh_secded_w.vh"

  localparam CHECK_W = cvh_secded_check_w(`CVH_DB_WORD_W + 1);
  localparam CHECK_LSB = `CVH_DATA_W;
  localparam CODE_W = `CVH_DB_WORD_W + 1 + CHECK_W;
  localparam LB_ROW_W = $clog2(2 * LINE_BUFS);
  localparam VD_ROW_W = $clog2(2 * VICTIMS);

  genvar w;

  // Row image of a flip of one word's codeword: data bits, then the shared
  // poison bit, then the word's check bits
  function automatic [`CVH_DB_ROW_W-1:0] row_flip;
    input valid;
    input [`CVH_DB_WORDS-1:0] words;
    input [CODE_W-1:0] bits;
    integer i;
    begin
      row_flip = {`CVH_DB_ROW_W{1'b0}};
      for (i = 0; i < `CVH_DB_WORDS; i = i + 1) begin
        if (valid && words[i]) begin
          row_flip[i*`CVH_DB_WORD_W+:`CVH_DB_WORD_W] = bits[`CVH_DB_WORD_W-1:0];
          row_flip[`CVH_DB_POISON_BIT] = row_flip[`CVH_DB_POISON_BIT] | bits[`CVH_DB_WORD_W];
          row_flip[CHECK_LSB+i*CHECK_W+:CHECK_W] = bits[CODE_W-1-:CHECK_W];
        end
      end
    end
  endfunction

  // First word with the worst error, and its syndrome
  function automatic [9:0] error_detail;
    input [`CVH_DB_WORDS-1:0] corr;
    input [`CVH_DB_WORDS-1:0] uncorr;
    input [`CVH_DB_WORDS*CHECK_W-1:0] syndromes;
    integer i;
    reg [`CVH_DB_WORDS-1:0] pick;
    begin
      pick = (|uncorr) ? uncorr : corr;
      error_detail = 10'd0;
      for (i = `CVH_DB_WORDS - 1; i >= 0; i = i - 1) begin
        if (pick[i]) begin
          error_detail = {i[1:0], syndromes[i*CHECK_W+:CHECK_W]};
        end
      end
    end
  endfunction

  // --------------------------------------------------------------------------
  // Line buffer
  // --------------------------------------------------------------------------
  wire [`CVH_DB_ROW_W-1:0] lb_wr_code;
  wire [`CVH_DB_ROW_W-1:0] lb_rd_code;
  wire [`CVH_DB_WORDS*CHECK_W-1:0] lb_syndromes;
  wire [  `CVH_DATA_W-1:0] lb_fix_data;
  wire [`CVH_DB_WORDS-1:0] lb_fix_poison;
  wire [`CVH_DB_WORDS-1:0] lb_word_corr;
  wire [`CVH_DB_WORDS-1:0] lb_word_uncorr;

  assign lb_wr_code[`CVH_DATA_W-1:0]    = lb_wr_data;
  assign lb_wr_code[`CVH_DB_POISON_BIT] = lb_wr_poison;

  // Encode and decode per word
  generate
    for (w = 0; w < `CVH_DB_WORDS; w = w + 1) begin : g_lb_word

      cvh_secded_enc #(
          .DATA_W (`CVH_DB_WORD_W + 1),
          .CHECK_W(CHECK_W)
      ) u_enc (
          .data ({lb_wr_poison, lb_wr_data[w*`CVH_DB_WORD_W+:`CVH_DB_WORD_W]}),
          .check(lb_wr_code[CHECK_LSB+w*CHECK_W+:CHECK_W])
      );

      cvh_secded_dec #(
          .DATA_W (`CVH_DB_WORD_W + 1),
          .CHECK_W(CHECK_W)
      ) u_dec (
          .data({lb_rd_code[`CVH_DB_POISON_BIT], lb_rd_code[w*`CVH_DB_WORD_W+:`CVH_DB_WORD_W]}),
          .check(lb_rd_code[CHECK_LSB+w*CHECK_W+:CHECK_W]),
          .data_out({lb_fix_poison[w], lb_fix_data[w*`CVH_DB_WORD_W+:`CVH_DB_WORD_W]}),
          .err_corr(lb_word_corr[w]),
          .err_uncorr(lb_word_uncorr[w]),
          .syndrome(lb_syndromes[w*CHECK_W+:CHECK_W])
      );
    end
  endgenerate

  // Injection on the write path
  wire                     lb_flip_valid;
  wire [`CVH_DB_WORDS-1:0] lb_flip_word;
  wire [       CODE_W-1:0] lb_flip_bits;

  cvh_inject #(
      .WORDS (`CVH_DB_WORDS),
      .CODE_W(CODE_W)
  ) u_lb_inject (
      .clk         (clk),
      .rst_n       (rst_n),
      .inj_arm     (lb_inj_arm),
      .inj_double  (inj_double),
      .inj_repeat  (inj_repeat),
      .inj_random  (inj_random),
      .inj_interval(inj_interval),
      .inj_bit     (inj_bit),
      .inj_word    (inj_word),
      .write_valid (lb_wr_valid),
      .flip_valid  (lb_flip_valid),
      .flip_word   (lb_flip_word),
      .flip_bits   (lb_flip_bits),
      .inj_done    (lb_inj_done)
  );

  wire [`CVH_DB_ROW_W-1:0] lb_wr_stored = lb_wr_code ^ row_flip(lb_flip_valid, lb_flip_word, lb_flip_bits);

  cvh_ram_1r1w #(
      .WIDTH(`CVH_DB_ROW_W),
      .DEPTH(2 * LINE_BUFS)
  ) u_lb_ram (
      .clk  (clk),
      .wen  (lb_wr_valid),
      .waddr(lb_wr_row),
      .wdata(lb_wr_stored),
      .ren  (lb_rd_valid || cp_rd_valid),
      .raddr(cp_rd_valid ? cp_rd_row : lb_rd_row),
      .rdata(lb_rd_code)
  );

  // Read pipeline
  reg                   lb_ram_valid_reg;
  reg                   lb_out_valid_reg;
  reg [`CVH_DATA_W-1:0] lb_out_data_reg;
  reg                   lb_out_poison_reg;
  reg                   lb_out_corr_reg;
  reg                   lb_out_uncorr_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      lb_ram_valid_reg <= 1'b0;
      lb_out_valid_reg <= 1'b0;
    end else begin
      lb_ram_valid_reg <= lb_rd_valid;
      lb_out_valid_reg <= lb_ram_valid_reg;
    end
  end

  // Copy reads
  reg cp_ram_valid_reg;
  reg cp_out_valid_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      cp_ram_valid_reg <= 1'b0;
      cp_out_valid_reg <= 1'b0;
    end else begin
      cp_ram_valid_reg <= cp_rd_valid;
      cp_out_valid_reg <= cp_ram_valid_reg;
    end
  end

  assign cp_rd_data_valid = cp_out_valid_reg;

  // Error detail follows the row through the pipeline
  reg [LB_ROW_W-1:0] lb_ram_row_reg;
  reg [LB_ROW_W-1:0] lb_out_row_reg;
  reg [          9:0] lb_out_detail_reg;

  always @(posedge clk) begin
    if (lb_rd_valid || cp_rd_valid) begin
      lb_ram_row_reg <= cp_rd_valid ? cp_rd_row : lb_rd_row;
    end
    if (lb_ram_valid_reg || cp_ram_valid_reg) begin
      lb_out_row_reg    <= lb_ram_row_reg;
      lb_out_detail_reg <= error_detail(lb_word_corr, lb_word_uncorr, lb_syndromes);
    end
  end

  assign lb_rd_err_row      = lb_out_row_reg;
  assign lb_rd_err_word     = lb_out_detail_reg[9:8];
  assign lb_rd_err_syndrome = lb_out_detail_reg[7:0];

  // An uncorrectable word poisons the whole beat and outranks a corrected one.
  always @(posedge clk) begin
    if (lb_ram_valid_reg || cp_ram_valid_reg) begin
      lb_out_data_reg   <= lb_fix_data;
      lb_out_poison_reg <= (|lb_fix_poison) || (|lb_word_uncorr);
      lb_out_corr_reg   <= (|lb_word_corr) && !(|lb_word_uncorr);
      lb_out_uncorr_reg <= |lb_word_uncorr;
    end
  end

  assign lb_rd_data_valid = lb_out_valid_reg;
  assign lb_rd_data       = lb_out_data_reg;
  assign lb_rd_poison     = lb_out_poison_reg;
  assign lb_rd_corr       = lb_out_corr_reg;
  assign lb_rd_uncorr     = lb_out_uncorr_reg;

  // --------------------------------------------------------------------------
  // Victim data
  // --------------------------------------------------------------------------
  wire [`CVH_DB_ROW_W-1:0] vd_wr_code;
  wire [`CVH_DB_ROW_W-1:0] vd_rd_code;
  wire [`CVH_DB_WORDS*CHECK_W-1:0] vd_syndromes;
  wire [  `CVH_DATA_W-1:0] vd_fix_data;
  wire [`CVH_DB_WORDS-1:0] vd_fix_poison;
  wire [`CVH_DB_WORDS-1:0] vd_word_corr;
  wire [`CVH_DB_WORDS-1:0] vd_word_uncorr;

  // Copy writes take the port in cycles the intake leaves free
  wire                         vd_in_valid = vd_wr_valid || cp_wr_valid;
  wire [$clog2(2*VICTIMS)-1:0] vd_in_row = vd_wr_valid ? vd_wr_row : cp_wr_row;
  wire [      `CVH_DATA_W-1:0] vd_in_data = vd_wr_valid ? vd_wr_data : cp_wr_data;
  wire                         vd_in_poison = vd_wr_valid ? vd_wr_poison : cp_wr_poison;

  assign vd_wr_code[`CVH_DATA_W-1:0]    = vd_in_data;
  assign vd_wr_code[`CVH_DB_POISON_BIT] = vd_in_poison;

  // Encode and decode per word
  generate
    for (w = 0; w < `CVH_DB_WORDS; w = w + 1) begin : g_vd_word

      cvh_secded_enc #(
          .DATA_W (`CVH_DB_WORD_W + 1),
          .CHECK_W(CHECK_W)
      ) u_enc (
          .data ({vd_in_poison, vd_in_data[w*`CVH_DB_WORD_W+:`CVH_DB_WORD_W]}),
          .check(vd_wr_code[CHECK_LSB+w*CHECK_W+:CHECK_W])
      );

      cvh_secded_dec #(
          .DATA_W (`CVH_DB_WORD_W + 1),
          .CHECK_W(CHECK_W)
      ) u_dec (
          .data({vd_rd_code[`CVH_DB_POISON_BIT], vd_rd_code[w*`CVH_DB_WORD_W+:`CVH_DB_WORD_W]}),
          .check(vd_rd_code[CHECK_LSB+w*CHECK_W+:CHECK_W]),
          .data_out({vd_fix_poison[w], vd_fix_data[w*`CVH_DB_WORD_W+:`CVH_DB_WORD_W]}),
          .err_corr(vd_word_corr[w]),
          .err_uncorr(vd_word_uncorr[w]),
          .syndrome(vd_syndromes[w*CHECK_W+:CHECK_W])
      );
    end
  endgenerate

  // Injection on the write path
  wire                     vd_flip_valid;
  wire [`CVH_DB_WORDS-1:0] vd_flip_word;
  wire [       CODE_W-1:0] vd_flip_bits;

  cvh_inject #(
      .WORDS (`CVH_DB_WORDS),
      .CODE_W(CODE_W)
  ) u_vd_inject (
      .clk         (clk),
      .rst_n       (rst_n),
      .inj_arm     (vd_inj_arm),
      .inj_double  (inj_double),
      .inj_repeat  (inj_repeat),
      .inj_random  (inj_random),
      .inj_interval(inj_interval),
      .inj_bit     (inj_bit),
      .inj_word    (inj_word),
      .write_valid (vd_in_valid),
      .flip_valid  (vd_flip_valid),
      .flip_word   (vd_flip_word),
      .flip_bits   (vd_flip_bits),
      .inj_done    (vd_inj_done)
  );

  wire [`CVH_DB_ROW_W-1:0] vd_wr_stored = vd_wr_code ^ row_flip(vd_flip_valid, vd_flip_word, vd_flip_bits);

  cvh_ram_1r1w #(
      .WIDTH(`CVH_DB_ROW_W),
      .DEPTH(2 * VICTIMS)
  ) u_vd_ram (
      .clk  (clk),
      .wen  (vd_in_valid),
      .waddr(vd_in_row),
      .wdata(vd_wr_stored),
      .ren  (vd_rd_valid),
      .raddr(vd_rd_row),
      .rdata(vd_rd_code)
  );

  // Read pipeline
  reg                   vd_ram_valid_reg;
  reg                   vd_out_valid_reg;
  reg [`CVH_DATA_W-1:0] vd_out_data_reg;
  reg                   vd_out_poison_reg;
  reg                   vd_out_corr_reg;
  reg                   vd_out_uncorr_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      vd_ram_valid_reg <= 1'b0;
      vd_out_valid_reg <= 1'b0;
    end else begin
      vd_ram_valid_reg <= vd_rd_valid;
      vd_out_valid_reg <= vd_ram_valid_reg;
    end
  end

  // Error detail follows the row through the pipeline
  reg [VD_ROW_W-1:0] vd_ram_row_reg;
  reg [VD_ROW_W-1:0] vd_out_row_reg;
  reg [          9:0] vd_out_detail_reg;

  always @(posedge clk) begin
    if (vd_rd_valid) begin
      vd_ram_row_reg <= vd_rd_row;
    end
    if (vd_ram_valid_reg) begin
      vd_out_row_reg    <= vd_ram_row_reg;
      vd_out_detail_reg <= error_detail(vd_word_corr, vd_word_uncorr, vd_syndromes);
    end
  end

  assign vd_rd_err_row      = vd_out_row_reg;
  assign vd_rd_err_word     = vd_out_detail_reg[9:8];
  assign vd_rd_err_syndrome = vd_out_detail_reg[7:0];

  // An uncorrectable word poisons the whole beat and outranks a corrected one.
  always @(posedge clk) begin
    if (vd_ram_valid_reg) begin
      vd_out_data_reg   <= vd_fix_data;
      vd_out_poison_reg <= (|vd_fix_poison) || (|vd_word_uncorr);
      vd_out_corr_reg   <= (|vd_word_corr) && !(|vd_word_uncorr);
      vd_out_uncorr_reg <= |vd_word_uncorr;
    end
  end

  assign vd_rd_data_valid = vd_out_valid_reg;
  assign vd_rd_data       = vd_out_data_reg;
  assign vd_rd_poison     = vd_out_poison_reg;
  assign vd_rd_corr       = vd_out_corr_reg;
  assign vd_rd_uncorr     = vd_out_uncorr_reg;

endmodule
