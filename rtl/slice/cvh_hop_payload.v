// ============================================================================
// cvh_hop_payload.v
// Atomic operands and I/O write data per tracker
// ============================================================================
`include "cvh_defs.vh"

module cvh_hop_payload #(
    parameter TRACKERS = 64
) (
    input wire clk,
    input wire rst_n,

    // Atomic accepted on s_req, and the atomic class head leaving its buffer
    input wire                      req_atomic,
    input wire [`CVH_LINE_OFS_W-1:0] req_offset,
    input wire [    `CVH_ATOP_W-1:0] req_atop,
    input wire                      req_atsize,
    input wire [               63:0] req_operand,
    input wire [               63:0] req_compare,
    input wire                      atomic_take,

    // I/O write payload of the I/O head taken in the previous cycle
    input wire [`CVH_LINE_STRB_W+`CVH_LINE_W-1:0] io_payload,

    // Allocation
    input wire                        alloc_valid,
    input wire [$clog2(TRACKERS)-1:0] alloc_trk,
    input wire [    `CVH_CLASS_W-1:0] alloc_class,

    // Read, data in the next cycle
    input  wire                                    rd_valid,
    input  wire [            $clog2(TRACKERS)-1:0] rd_trk,
    output wire [`CVH_LINE_STRB_W+`CVH_LINE_W-1:0] rd_data
);

  localparam PAY_W = `CVH_LINE_STRB_W + `CVH_LINE_W;
  localparam OPD_W = `CVH_LINE_OFS_W + `CVH_ATOP_W + 1 + 64 + 64;
  localparam DEPTH = `CVH_CRD_ATOMIC;
  localparam PTR_W = $clog2(DEPTH);

  // ==========================================================================
  // Operand queue beside the atomic class buffer
  // ==========================================================================

  // The queue holds one entry per atomic credit and pops whenever the class
  // head leaves, whatever its outcome, so it stays in step with the buffer.
  // A popped slot keeps its operands through the allocation cycle.
  reg [OPD_W-1:0] opd_reg       [0:DEPTH-1];
  reg [PTR_W-1:0] wr_ptr_reg;
  reg [PTR_W-1:0] rd_ptr_reg;
  reg [PTR_W-1:0] taken_ptr_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr_reg    <= {PTR_W{1'b0}};
      rd_ptr_reg    <= {PTR_W{1'b0}};
      taken_ptr_reg <= {PTR_W{1'b0}};
    end else begin
      if (req_atomic) begin
        wr_ptr_reg <= wr_ptr_reg + 1'b1;
      end
      if (atomic_take) begin
        rd_ptr_reg    <= rd_ptr_reg + 1'b1;
        taken_ptr_reg <= rd_ptr_reg;
      end
    end
  end

  always @(posedge clk) begin
    if (req_atomic) begin
      opd_reg[wr_ptr_reg] <= {req_offset, req_atop, req_atsize, req_compare, req_operand};
    end
  end

  // ==========================================================================
  // Payload RAM
  // ==========================================================================

  wire             wr_atomic = alloc_valid && (alloc_class == `CVH_CLASS_ATOMIC);
  wire             wr_io = alloc_valid && (alloc_class == `CVH_CLASS_IO);
  wire [PAY_W-1:0] wr_data = wr_io ? io_payload
                                   : {{(PAY_W - OPD_W) {1'b0}}, opd_reg[taken_ptr_reg]};

  cvh_ram_1r1w #(
      .WIDTH(PAY_W),
      .DEPTH(TRACKERS)
  ) u_ram (
      .clk  (clk),
      .wen  (wr_atomic || wr_io),
      .waddr(alloc_trk),
      .wdata(wr_data),
      .ren  (rd_valid),
      .raddr(rd_trk),
      .rdata(rd_data)
  );

endmodule
