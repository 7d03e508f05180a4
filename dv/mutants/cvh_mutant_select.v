// ============================================================================
// cvh_mutant_select.v
// Mutant row selector of the combined test copy
// ============================================================================
// Used only in the combined copy that dv/mutants/run.sh builds, never in the
// design. The value is set once from the plusarg and stays, so every row but
// the selected one keeps its original text. Zero selects no row.
module cvh_mutant_select #(
    parameter WIDTH = 16
) (
    output reg [WIDTH-1:0] value
);

  initial begin
    if (!$value$plusargs("mutant_select=%d", value)) begin
      value = {WIDTH{1'b0}};
    end
  end

endmodule
