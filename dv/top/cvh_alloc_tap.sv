// ============================================================================
// cvh_alloc_tap.sv
// Tracker allocations reported to the reference model
// ============================================================================
`include "cvh_defs.vh"

module cvh_alloc_tap (
    input logic                     clk,
    input logic                     rst_n,
    input logic [`CVH_SLICE_W-1:0]  slice_id,
    input logic                     alloc_valid,
    input logic [`CVH_CLASS_W-1:0]  alloc_class,
    input logic [ `CVH_CORE_W-1:0]  alloc_src,
    input logic [  `CVH_TXN_W-1:0]  alloc_txn
);

  import "DPI-C" function void tb_allocate(input int slice, input int core, input int txn);

  // I/O operations are ordered by the bridge model, not by core and txn
  always @(posedge clk) begin
    if (rst_n && alloc_valid && (alloc_class != `CVH_CLASS_IO)) begin
      tb_allocate(int'(slice_id), int'(alloc_src), int'(alloc_txn));
    end
  end

endmodule

bind cvh_slice cvh_alloc_tap u_cvh_alloc_tap (
    .clk        (clk),
    .rst_n      (rst_n),
    .slice_id   (slice_id),
    .alloc_valid(alloc_valid),
    .alloc_class(alloc_class),
    .alloc_src  (alloc_src),
    .alloc_txn  (alloc_txn)
);
