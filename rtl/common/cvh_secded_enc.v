// ============================================================================
// cvh_secded_enc.v
// Extended Hamming SECDED encoder
// ============================================================================
module cvh_secded_enc #(
    parameter DATA_W  = 64,
    parameter CHECK_W = 8
) (
    input  wire [ DATA_W-1:0] data,
    output wire [CHECK_W-1:0] check
);

  localparam HAM_W = CHECK_W - 1;

  // Codeword position of each data bit, skipping the powers of two
  function integer data_pos(input integer index);
    integer pos;
    integer seen;
    begin
      pos  = 2;
      seen = 0;
      while (seen <= index) begin
        pos = pos + 1;
        if ((pos & (pos - 1)) != 0) seen = seen + 1;
      end
      data_pos = pos;
    end
  endfunction

  // Position-coded data bits
  wire [HAM_W-1:0] coded[0:DATA_W-1];

  genvar k;
  generate
    for (k = 0; k < DATA_W; k = k + 1) begin : g_pos
      localparam integer POS = data_pos(k);
      assign coded[k] = data[k] ? POS[HAM_W-1:0] : {HAM_W{1'b0}};
    end
  endgenerate

  // Hamming checks and overall parity
  reg     [HAM_W-1:0] ham;
  integer             i;
  always @* begin
    ham = {HAM_W{1'b0}};
    for (i = 0; i < DATA_W; i = i + 1) begin
      ham = ham ^ coded[i];
    end
  end

  assign check = {^{data, ham}, ham};

endmodule
