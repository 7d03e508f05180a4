// ============================================================================
// cvh_mem_axi_rd_chk.sv
// AXI read channel rules at the memory port
// ============================================================================
`include "cvh_defs.vh"

module cvh_mem_axi_rd_chk (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     m_axi_arvalid,
    input logic                     m_axi_arready,
    input logic [`CVH_AXI_ID_W-1:0] m_axi_arid,
    input logic [              7:0] m_axi_arlen,
    input logic                     m_axi_rvalid,
    input logic                     m_axi_rready,
    input logic [`CVH_AXI_ID_W-1:0] m_axi_rid,
    input logic                     m_axi_rlast
);

  localparam IDS = 1 << `CVH_AXI_ID_W;
  localparam COUNT_W = 8;
  localparam [COUNT_W-1:0] COUNT_MAX = {COUNT_W{1'b1}};

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // A test that sends R beats with no read in flight on purpose gives
  // +allow_stray_r_beats. It turns off a_r_id_open only, and such beats are
  // then left out of the counts below.
  bit stray_allowed;

  initial stray_allowed = $test$plusargs("allow_stray_r_beats");

  // ==========================================================================
  // Outstanding reads and beats per ID
  // ==========================================================================

  // Bursts of one ID are answered in order, so the beat count belongs to the
  // oldest open AR of the ID
  logic [COUNT_W-1:0] open_reg [IDS];
  logic [        7:0] beats_reg[IDS];

  wire ar_take = m_axi_arvalid && m_axi_arready;
  wire r_take = m_axi_rvalid && m_axi_rready && open_reg[m_axi_rid] != '0;
  wire r_end = r_take && m_axi_rlast;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < IDS; i++) begin
        open_reg[i]  <= '0;
        beats_reg[i] <= '0;
      end
    end else begin
      if (r_take) begin
        beats_reg[m_axi_rid] <= m_axi_rlast ? 8'd0 : beats_reg[m_axi_rid] + 8'd1;
      end

      // An AR and a last beat of different IDs can meet in one cycle, and
      // both counts move
      if (ar_take && !(r_end && m_axi_rid == m_axi_arid)) begin
        open_reg[m_axi_arid] <= open_reg[m_axi_arid] + 1'b1;
      end
      if (r_end && !(ar_take && m_axi_rid == m_axi_arid)) begin
        open_reg[m_axi_rid] <= open_reg[m_axi_rid] - 1'b1;
      end
    end
  end

  // ==========================================================================
  // Address channel, driven by the slice
  // ==========================================================================

  a_ar_line_len :
  assert property (m_axi_arvalid |-> m_axi_arlen == `CVH_AXI_LINE_LEN)
  else $error("%m: AR with length %0d", m_axi_arlen);

  // The counters are wide enough for any design size
  a_ar_count_room :
  assert property (ar_take |-> open_reg[m_axi_arid] != COUNT_MAX)
  else $error("%m: more reads of ID %0d open than the checker counts", m_axi_arid);

  // ==========================================================================
  // Read data channel, driven by the memory
  // ==========================================================================

  // RVALID may rise only after the AR of its burst has been accepted, so the
  // rule holds whether or not RREADY is high
  a_r_id_open :
  assert property (m_axi_rvalid && !stray_allowed |-> open_reg[m_axi_rid] != '0)
  else $error("%m: R beat with ID %0d, which has no accepted AR open", m_axi_rid);

  a_r_last :
  assert property (r_take |-> m_axi_rlast == (beats_reg[m_axi_rid] == `CVH_AXI_LINE_LEN))
  else $error("%m: R beat %0d of ID %0d with RLAST %0b", beats_reg[m_axi_rid], m_axi_rid,
                m_axi_rlast);

endmodule

bind cvh_mem cvh_mem_axi_rd_chk u_cvh_mem_axi_rd_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .m_axi_arvalid(m_axi_arvalid),
    .m_axi_arready(m_axi_arready),
    .m_axi_arid   (m_axi_arid),
    .m_axi_arlen  (m_axi_arlen),
    .m_axi_rvalid (m_axi_rvalid),
    .m_axi_rready (m_axi_rready),
    .m_axi_rid    (m_axi_rid),
    .m_axi_rlast  (m_axi_rlast)
);
