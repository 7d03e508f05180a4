// ============================================================================
// cvh_databuf.v
// Line buffer and victim data RAMs with SECDED
// ============================================================================
`include "cvh_defs.vh"

module cvh_databuf #(
    parameter TRACKERS = 64,
    parameter VICTIMS  = 64
) (
    input  wire                          clk,
    input  wire                          rst_n,
    // Line buffer write
    input  wire                          lb_wr_valid,
    input  wire [$clog2(2*TRACKERS)-1:0] lb_wr_row,
    input  wire [       `CVH_DATA_W-1:0] lb_wr_data,
    input  wire                          lb_wr_poison,
    // Line buffer read
    input  wire                          lb_rd_valid,
    input  wire [$clog2(2*TRACKERS)-1:0] lb_rd_row,
    output wire                          lb_rd_data_valid,
    output wire [       `CVH_DATA_W-1:0] lb_rd_data,
    output wire                          lb_rd_poison,
    output wire                          lb_rd_corr,
    output wire                          lb_rd_uncorr,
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
    // Line buffer read for the copy into a victim entry; the caller keeps the
    // CompData sender off the port, and the data returns on lb_rd_*
    input  wire                          cp_rd_valid,
    input  wire [$clog2(2*TRACKERS)-1:0] cp_rd_row,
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

  genvar w;

  // --------------------------------------------------------------------------
  // Line buffer
  // --------------------------------------------------------------------------
  wire [`CVH_DB_ROW_W-1:0] lb_wr_code;
  wire [`CVH_DB_ROW_W-1:0] lb_rd_code;
  wire [  `CVH_DATA_W-1:0] lb_fix_data;
  wire [`CVH_DB_WORDS-1:0] lb_fix_poison;
  wire [`CVH_DB_WORDS-1:0] lb_word_corr;
  wire [`CVH_DB_WORDS-1:0] lb_word_uncorr;

  assign lb_wr_code[`CVH_DATA_W-1:0]    = lb_wr_data;
  assign lb_wr_code[`CVH_DB_POISON_BIT] = lb_wr_poison;

  // Encode and decode per word
  generate
    for (w = 0; w < `CVH_DB_WORDS; w = w + 1) begin : g_lb_word
      wire [CHECK_W-1:0] unused_syndrome;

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
          .syndrome(unused_syndrome)
      );
    end
  endgenerate

  cvh_ram_1r1w #(
      .WIDTH(`CVH_DB_ROW_W),
      .DEPTH(2 * TRACKERS)
  ) u_lb_ram (
      .clk  (clk),
      .wen  (lb_wr_valid),
      .waddr(lb_wr_row),
      .wdata(lb_wr_code),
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
      wire [CHECK_W-1:0] unused_syndrome;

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
          .syndrome(unused_syndrome)
      );
    end
  endgenerate

  cvh_ram_1r1w #(
      .WIDTH(`CVH_DB_ROW_W),
      .DEPTH(2 * VICTIMS)
  ) u_vd_ram (
      .clk  (clk),
      .wen  (vd_in_valid),
      .waddr(vd_in_row),
      .wdata(vd_wr_code),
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
