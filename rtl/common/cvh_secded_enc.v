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

  // Data bits whose position has one check bit set
  function [DATA_W-1:0] check_mask(input integer check_bit);
    integer index;
    begin
      check_mask = {DATA_W{1'b0}};
      for (index = 0; index < DATA_W; index = index + 1) begin
        check_mask[index] = ((data_pos(index) >> check_bit) & 1) != 0;
      end
    end
  endfunction

  // Hamming checks and overall parity
  wire [HAM_W-1:0] ham;

  genvar j;
  generate
    for (j = 0; j < HAM_W; j = j + 1) begin : g_check
      localparam [DATA_W-1:0] MASK = check_mask(j);
      assign ham[j] = ^(data & MASK);
    end
  endgenerate

  assign check = {^{data, ham}, ham};

endmodule
