// ============================================================================
// cvh_iobridge_beat.v
// Next address of an AXI burst within its page
// ============================================================================
`include "cvh_defs.vh"

module cvh_iobridge_beat #(
    parameter PAGE_W = 12
) (
    input  wire [PAGE_W-1:0] addr,
    input  wire [       2:0] size,
    input  wire [       7:0] len,
    input  wire [       1:0] burst,
    input  wire              line_step,
    output wire [PAGE_W-1:0] next_addr,
    output wire [       6:0] line_beats,
    output wire              wrap_in_line,
    output wire [       4:0] lane_lo,
    output wire [       4:0] lane_hi
);

  localparam LINE_BYTES = 64;

  // Size and wrap masks
  wire [       5:0] size_mask = ~(6'h3F << size);
  wire [PAGE_W-1:0] size_mask_page = {{(PAGE_W - 6) {1'b0}}, size_mask};
  wire [PAGE_W-1:0] wrap_mask = ({{(PAGE_W - 8) {1'b0}}, len} << size) | size_mask_page;
  wire              is_wrap = (burst == `CVH_AXI_BURST_WRAP);

  // Step from the aligned beat, or from the line base
  wire [PAGE_W-1:0] aligned = addr & ~size_mask_page;
  wire [PAGE_W-1:0] line_base = {addr[PAGE_W-1:6], 6'd0};
  wire [PAGE_W-1:0] base = line_step ? line_base : aligned;
  wire [PAGE_W-1:0] step = line_step ? LINE_BYTES[PAGE_W-1:0] : ({{(PAGE_W - 1) {1'b0}}, 1'b1} << size);
  wire [PAGE_W-1:0] stepped = base + step;

  assign next_addr = is_wrap ? ((addr & ~wrap_mask) | (stepped & wrap_mask)) : stepped;

  // Beats from this one to the end of its line
  wire [6:0] to_line_end = 7'd64 - {1'b0, aligned[5:0]};
  assign line_beats   = to_line_end >> size;
  assign wrap_in_line = is_wrap && (wrap_mask[PAGE_W-1:6] == {(PAGE_W - 6) {1'b0}});

  // Byte lanes of this beat
  assign lane_lo = addr[4:0];
  assign lane_hi = aligned[4:0] | size_mask[4:0];

endmodule
