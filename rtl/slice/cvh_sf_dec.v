// ============================================================================
// cvh_sf_dec.v
// SECDED decode and correction of one row
// ============================================================================

module cvh_sf_dec #(
    parameter ENTRIES = 12,
    parameter DATA_W  = 65,
    parameter CHECK_W = 8
) (
    input  wire [ENTRIES*(DATA_W+CHECK_W)-1:0] code,
    output wire [ENTRIES*(DATA_W+CHECK_W)-1:0] code_out,
    output wire [                 ENTRIES-1:0] err_corr,
    output wire [                 ENTRIES-1:0] err_uncorr,
    output wire [         ENTRIES*CHECK_W-1:0] syndrome
);

  localparam CODE_W = DATA_W + CHECK_W;
  localparam HAM_W = CHECK_W - 1;

  genvar w, c;
  generate
    for (w = 0; w < ENTRIES; w = w + 1) begin : g_entry
      wire [CHECK_W-1:0] check = code[w*CODE_W+DATA_W+:CHECK_W];
      wire [CHECK_W-1:0] entry_syndrome;
      wire [  HAM_W-1:0] ham_syn = entry_syndrome[HAM_W-1:0];
      wire               parity_err = entry_syndrome[HAM_W];

      cvh_secded_dec #(
          .DATA_W (DATA_W),
          .CHECK_W(CHECK_W)
      ) u_dec (
          .data      (code[w*CODE_W+:DATA_W]),
          .check     (check),
          .data_out  (code_out[w*CODE_W+:DATA_W]),
          .err_corr  (err_corr[w]),
          .err_uncorr(err_uncorr[w]),
          .syndrome  (entry_syndrome)
      );

      // Check bits corrected in place, so a corrected row is written back
      // without encoding it again. Hamming bit c sits at position 2^c and the
      // overall parity bit at position 0.
      for (c = 0; c < HAM_W; c = c + 1) begin : g_check
        localparam [HAM_W-1:0] POS = 1 << c;
        assign code_out[w*CODE_W+DATA_W+c] = check[c] ^ (parity_err && ham_syn == POS);
      end
      assign code_out[w*CODE_W+DATA_W+HAM_W] =
          check[HAM_W] ^ (parity_err && ham_syn == {HAM_W{1'b0}});

      assign syndrome[w*CHECK_W+:CHECK_W] = entry_syndrome;
    end
  endgenerate

endmodule
