// ============================================================================
// cvh_io_in.v
// I/O class input buffer from the bridge
// ============================================================================
`include "cvh_defs.vh"

module cvh_io_in (
    input wire clk,
    input wire rst_n,
    input wire init_done,

    // Bridge request port
    input  wire                       io_req_valid,
    output wire                       io_req_ready,
    input  wire                       io_req_write,
    input  wire [      `CVH_LA_W-1:0] io_req_la,
    input  wire [  `CVH_IO_TAG_W-1:0] io_req_tag,
    input  wire [`CVH_LINE_STRB_W-1:0] io_req_strb,
    input  wire [    `CVH_LINE_W-1:0] io_req_data,

    // Head offered to the tracker pick
    output wire                     head_valid,
    output wire [`CVH_REQ_OP_W-1:0] head_opcode,
    output wire [    `CVH_LA_W-1:0] head_la,
    output wire [`CVH_IO_TAG_W-1:0] head_tag,
    input  wire                     head_take,

    // Write payload of the entry taken in the previous cycle
    output wire [`CVH_LINE_STRB_W+`CVH_LINE_W-1:0] taken_payload
);

  localparam DEPTH = 2;
  localparam PAY_W = `CVH_LINE_STRB_W + `CVH_LINE_W;
  localparam HDR_W = `CVH_REQ_OP_W + `CVH_LA_W + `CVH_IO_TAG_W;

  // ==========================================================================
  // Storage
  // ==========================================================================

  // A slot popped in one cycle keeps its payload through the next, because a
  // push can only land in a slot that was already free before the pop.
  reg  [HDR_W-1:0] hdr_reg     [0:DEPTH-1];
  reg  [PAY_W-1:0] pay_reg     [0:DEPTH-1];
  reg              wr_ptr_reg;
  reg              rd_ptr_reg;
  reg              taken_ptr_reg;
  reg  [      1:0] count_reg;
  reg              ready_reg;

  wire             push = io_req_valid && io_req_ready;
  wire             pop = head_take && head_valid;

  wire [`CVH_REQ_OP_W-1:0] opcode = !io_req_write ? `CVH_REQ_IO_READ
                                  : (&io_req_strb) ? `CVH_REQ_IO_WRITE_FULL
                                  : `CVH_REQ_IO_WRITE;

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr_reg    <= 1'b0;
      rd_ptr_reg    <= 1'b0;
      taken_ptr_reg <= 1'b0;
      count_reg     <= 2'd0;
      ready_reg     <= 1'b0;
    end else begin
      ready_reg <= init_done;
      if (push) begin
        wr_ptr_reg <= !wr_ptr_reg;
      end
      if (pop) begin
        rd_ptr_reg    <= !rd_ptr_reg;
        taken_ptr_reg <= rd_ptr_reg;
      end
      count_reg <= count_reg + {1'b0, push} - {1'b0, pop};
    end
  end

  always @(posedge clk) begin
    if (push) begin
      hdr_reg[wr_ptr_reg] <= {opcode, io_req_la, io_req_tag};
      pay_reg[wr_ptr_reg] <= {io_req_strb, io_req_data};
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================

  wire [HDR_W-1:0] head = hdr_reg[rd_ptr_reg];

  assign io_req_ready  = ready_reg && (count_reg != DEPTH[1:0]);
  assign head_valid    = (count_reg != 2'd0);
  assign head_opcode   = head[HDR_W-1-:`CVH_REQ_OP_W];
  assign head_la       = head[`CVH_IO_TAG_W+:`CVH_LA_W];
  assign head_tag      = head[0+:`CVH_IO_TAG_W];
  assign taken_payload = pay_reg[taken_ptr_reg];

endmodule
