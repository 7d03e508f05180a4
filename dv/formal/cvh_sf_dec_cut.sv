// ============================================================================
// cvh_sf_dec_cut.sv
// Pass-through stand-in for the row decoder in proofs
// ============================================================================

// Read in place of rtl/slice/cvh_sf_dec.v by cvh_sf.sby. Stored rows are
// taken to hold no bit errors, so the row passes unchanged. The error flags
// and syndromes are left undriven and become free inputs (setundef), which
// keeps the corrected write-back and the parking of a pass reachable.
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

  assign code_out = code;

endmodule
