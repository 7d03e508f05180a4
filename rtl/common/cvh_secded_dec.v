// ============================================================================
// cvh_secded_dec.v
// Extended Hamming SECDED decoder
// ============================================================================
module cvh_secded_dec #(
    parameter DATA_W  = 64,
    parameter CHECK_W = 8
) (
    input  wire [ DATA_W-1:0] data,
    input  wire [CHECK_W-1:0] check,
    output wire [ DATA_W-1:0] data_out,
    output wire               err_corr,
    output wire               err_uncorr,
    output wire [CHECK_W-1:0] syndrome
);

  localparam HAM_W = CHECK_W - 1;
  localparam integer LAST_POS = DATA_W + HAM_W;

  function integer code_pos(input integer index);
    integer pos;
    integer seen;
    begin
      pos  = 2;
      seen = 0;
      while (seen <= index) begin
        pos = pos + 1;
        if ((pos & (pos - 1)) != 0) seen = seen + 1;
      end
      code_pos = pos;
    end
  endfunction

  // Recompute checks
  wire [CHECK_W-1:0] check_calc;

  cvh_secded_enc #(
      .DATA_W (DATA_W),
      .CHECK_W(CHECK_W)
  ) u_enc (
      .data (data),
      .check(check_calc)
  );

  // Syndrome
  wire [HAM_W-1:0] ham_syn = check_calc[HAM_W-1:0] ^ check[HAM_W-1:0];
  wire             parity_err = check_calc[HAM_W] ^ check[HAM_W] ^ (^ham_syn);

  assign syndrome = {parity_err, ham_syn};

  // Classify
  wire ham_zero = (ham_syn == {HAM_W{1'b0}});
  wire pos_valid = ({{(32 - HAM_W) {1'b0}}, ham_syn} <= LAST_POS[31:0]);

  // A parity error that points past the last position is at least a triple error.
  assign err_corr   = parity_err && (ham_zero || pos_valid);
  assign err_uncorr = (!parity_err && !ham_zero) || (parity_err && !ham_zero && !pos_valid);

  // Correct
  genvar k;
  generate
    for (k = 0; k < DATA_W; k = k + 1) begin : g_fix
      localparam integer POS = code_pos(k);
      assign data_out[k] = data[k] ^ (parity_err && (ham_syn == POS[HAM_W-1:0]));
    end
  endgenerate

endmodule
