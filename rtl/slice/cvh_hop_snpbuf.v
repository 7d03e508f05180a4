// ============================================================================
// cvh_hop_snpbuf.v
// Snoop data capture for home-executed operations
// ============================================================================
`include "cvh_defs.vh"

module cvh_hop_snpbuf #(
    parameter TRACKERS = 64
) (
    input wire clk,
    input wire rst_n,

    // Entry lifetime and interest
    input wire                        alloc_valid,
    input wire [$clog2(TRACKERS)-1:0] alloc_trk,
    input wire [        TRACKERS-1:0] want,

    // First beat of each SnpRespData, as judged by its tracker
    output wire                        first_valid,
    output wire [$clog2(TRACKERS)-1:0] first_trk,
    output wire [     `CVH_CORE_W-1:0] first_src,
    input  wire                        first_taken,

    // Inbound data channel, observed
    input wire                      s_dat_valid,
    input wire                      s_dat_ready,
    input wire [`CVH_SDAT_OP_W-1:0] s_dat_opcode,
    input wire [   `CVH_HTID_W-1:0] s_dat_htid,
    input wire [   `CVH_CORE_W-1:0] s_dat_src,
    input wire                      s_dat_beat,
    input wire [   `CVH_DATA_W-1:0] s_dat_data,
    input wire                      s_dat_poison,

    // Line captured
    output wire [TRACKERS-1:0] got,

    // Read, decoded two cycles later
    input  wire                      rd_valid,
    input  wire [$clog2(TRACKERS):0] rd_row,
    output wire                      rd_data_valid,
    output wire [   `CVH_DATA_W-1:0] rd_data,
    output wire                      rd_poison,
    output wire                      rd_corr,
    output wire                      rd_uncorr
);

  `include "cvh_secded_w.vh"

  localparam TRK_W = $clog2(TRACKERS);
  localparam CHECK_W = cvh_secded_check_w(`CVH_DB_WORD_W + 1);
  localparam CHECK_LSB = `CVH_DATA_W;
  localparam [TRACKERS-1:0] ONE = {{(TRACKERS - 1) {1'b0}}, 1'b1};

  genvar w;

  // ==========================================================================
  // Intake register
  // ==========================================================================

  reg                   in_valid_reg;
  reg  [     TRK_W-1:0] in_trk_reg;
  reg  [`CVH_CORE_W-1:0] in_src_reg;
  reg                   in_beat_reg;
  reg  [`CVH_DATA_W-1:0] in_data_reg;
  reg                   in_poison_reg;

  wire in_take = s_dat_valid && s_dat_ready && (s_dat_opcode == `CVH_SDAT_SNP_DATA)
                 && (s_dat_htid[`CVH_HTID_KIND] == `CVH_HTID_TRK)
                 && ({1'b0, s_dat_htid[`CVH_TRK_W-1:0]} < TRACKERS[`CVH_TRK_W:0]);

  always @(posedge clk) begin
    if (!rst_n) begin
      in_valid_reg <= 1'b0;
    end else begin
      in_valid_reg <= in_take;
    end
  end

  always @(posedge clk) begin
    if (in_take) begin
      in_trk_reg    <= s_dat_htid[TRK_W-1:0];
      in_src_reg    <= s_dat_src;
      in_beat_reg   <= s_dat_beat;
      in_data_reg   <= s_dat_data;
      in_poison_reg <= s_dat_poison;
    end
  end

  // ==========================================================================
  // First message wins
  // ==========================================================================

  // The tracker judges a message at its first beat, and a message it refuses
  // is never kept. Beat 1 may follow after idle cycles, so the capture stays
  // open from a kept beat 0 until the next beat that reaches this intake,
  // which is beat 1 of the same message because messages never interleave.
  reg  [TRACKERS-1:0] got_reg;
  reg                 open_reg;
  reg  [   TRK_W-1:0] open_trk_reg;

  assign first_valid = in_valid_reg && !in_beat_reg;
  assign first_trk   = in_trk_reg;
  assign first_src   = in_src_reg;

  wire keep0 = first_valid && want[in_trk_reg] && !got_reg[in_trk_reg] && first_taken;
  wire keep1 = in_valid_reg && in_beat_reg && open_reg && (open_trk_reg == in_trk_reg);
  wire keep = keep0 || keep1;

  wire [TRACKERS-1:0] alloc_mask = alloc_valid ? (ONE << alloc_trk) : {TRACKERS{1'b0}};
  wire [TRACKERS-1:0] got_mask = keep1 ? (ONE << in_trk_reg) : {TRACKERS{1'b0}};

  always @(posedge clk) begin
    if (!rst_n) begin
      got_reg  <= {TRACKERS{1'b0}};
      open_reg <= 1'b0;
    end else begin
      got_reg <= (got_reg | got_mask) & ~alloc_mask;
      if (in_valid_reg) begin
        open_reg <= keep0;
      end
    end
  end

  always @(posedge clk) begin
    if (first_valid) begin
      open_trk_reg <= in_trk_reg;
    end
  end

  assign got = got_reg;

  // ==========================================================================
  // Data RAM, coded as the line buffer
  // ==========================================================================

  wire [ `CVH_DB_ROW_W-1:0] wr_code;
  wire [ `CVH_DB_ROW_W-1:0] rd_code;
  wire [   `CVH_DATA_W-1:0] fix_data;
  wire [`CVH_DB_WORDS-1:0] fix_poison;
  wire [`CVH_DB_WORDS-1:0] word_corr;
  wire [`CVH_DB_WORDS-1:0] word_uncorr;

  assign wr_code[`CVH_DATA_W-1:0]    = in_data_reg;
  assign wr_code[`CVH_DB_POISON_BIT] = in_poison_reg;

  generate
    for (w = 0; w < `CVH_DB_WORDS; w = w + 1) begin : g_word
      wire [CHECK_W-1:0] unused_syndrome;

      cvh_secded_enc #(
          .DATA_W (`CVH_DB_WORD_W + 1),
          .CHECK_W(CHECK_W)
      ) u_enc (
          .data ({in_poison_reg, in_data_reg[w*`CVH_DB_WORD_W+:`CVH_DB_WORD_W]}),
          .check(wr_code[CHECK_LSB+w*CHECK_W+:CHECK_W])
      );

      cvh_secded_dec #(
          .DATA_W (`CVH_DB_WORD_W + 1),
          .CHECK_W(CHECK_W)
      ) u_dec (
          .data      ({rd_code[`CVH_DB_POISON_BIT], rd_code[w*`CVH_DB_WORD_W+:`CVH_DB_WORD_W]}),
          .check     (rd_code[CHECK_LSB+w*CHECK_W+:CHECK_W]),
          .data_out  ({fix_poison[w], fix_data[w*`CVH_DB_WORD_W+:`CVH_DB_WORD_W]}),
          .err_corr  (word_corr[w]),
          .err_uncorr(word_uncorr[w]),
          .syndrome  (unused_syndrome)
      );
    end
  endgenerate

  cvh_ram_1r1w #(
      .WIDTH(`CVH_DB_ROW_W),
      .DEPTH(2 * TRACKERS)
  ) u_ram (
      .clk  (clk),
      .wen  (keep),
      .waddr({in_trk_reg, in_beat_reg}),
      .wdata(wr_code),
      .ren  (rd_valid),
      .raddr(rd_row),
      .rdata(rd_code)
  );

  // Read pipeline
  reg                   ram_valid_reg;
  reg                   out_valid_reg;
  reg [`CVH_DATA_W-1:0] out_data_reg;
  reg                   out_poison_reg;
  reg                   out_corr_reg;
  reg                   out_uncorr_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      ram_valid_reg <= 1'b0;
      out_valid_reg <= 1'b0;
    end else begin
      ram_valid_reg <= rd_valid;
      out_valid_reg <= ram_valid_reg;
    end
  end

  // An uncorrectable word poisons the whole beat
  always @(posedge clk) begin
    if (ram_valid_reg) begin
      out_data_reg   <= fix_data;
      out_poison_reg <= (|fix_poison) || (|word_uncorr);
      out_corr_reg   <= (|word_corr) && !(|word_uncorr);
      out_uncorr_reg <= |word_uncorr;
    end
  end

  assign rd_data_valid = out_valid_reg;
  assign rd_data       = out_data_reg;
  assign rd_poison     = out_poison_reg;
  assign rd_corr       = out_corr_reg;
  assign rd_uncorr     = out_uncorr_reg;

endmodule
