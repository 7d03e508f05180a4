// ============================================================================
// cvh_sf_enc.v
// SECDED encode of snoop-filter entries
// ============================================================================

module cvh_sf_enc #(
    parameter ENTRIES = 12,
    parameter DATA_W  = 65,
    parameter CHECK_W = 8
) (
    input  wire [          ENTRIES*DATA_W-1:0] data,
    output wire [ENTRIES*(DATA_W+CHECK_W)-1:0] code
);

  localparam CODE_W = DATA_W + CHECK_W;

  genvar w;
  generate
    for (w = 0; w < ENTRIES; w = w + 1) begin : g_entry
      wire [CHECK_W-1:0] check;

      cvh_secded_enc #(
          .DATA_W (DATA_W),
          .CHECK_W(CHECK_W)
      ) u_enc (
          .data (data[w*DATA_W+:DATA_W]),
          .check(check)
      );

      assign code[w*CODE_W+:CODE_W] = {check, data[w*DATA_W+:DATA_W]};
    end
  endgenerate

endmodule
