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
    output wire [          ENTRIES*DATA_W-1:0] data,
    output wire [                 ENTRIES-1:0] err_corr,
    output wire [                 ENTRIES-1:0] err_uncorr
);

  localparam CODE_W = DATA_W + CHECK_W;

  genvar w;
  generate
    for (w = 0; w < ENTRIES; w = w + 1) begin : g_entry
      // Syndromes are not recorded by the snoop filter
      /* verilator lint_off UNUSEDSIGNAL */
      wire [CHECK_W-1:0] syndrome;
      /* verilator lint_on UNUSEDSIGNAL */

      cvh_secded_dec #(
          .DATA_W (DATA_W),
          .CHECK_W(CHECK_W)
      ) u_dec (
          .data      (code[w*CODE_W+:DATA_W]),
          .check     (code[w*CODE_W+DATA_W+:CHECK_W]),
          .data_out  (data[w*DATA_W+:DATA_W]),
          .err_corr  (err_corr[w]),
          .err_uncorr(err_uncorr[w]),
          .syndrome  (syndrome)
      );
    end
  endgenerate

endmodule
