// ============================================================================
// cvh_iobridge_wr.v
// I/O bridge write path, ordering and responses
// ============================================================================
`include "cvh_defs.vh"

module cvh_iobridge_wr #(
    parameter BURSTS = 16
) (
    input wire clk,
    input wire rst_n,
    input wire init_done_all,

    // AXI write channels
    input  wire                    s_axi_awvalid,
    output wire                    s_axi_awready,
    input  wire [`CVH_IO_ID_W-1:0] s_axi_awid,
    input  wire [   `CVH_PA_W-1:0] s_axi_awaddr,
    input  wire [             7:0] s_axi_awlen,
    input  wire [             2:0] s_axi_awsize,
    input  wire [             1:0] s_axi_awburst,
    input  wire                    s_axi_wvalid,
    output wire                    s_axi_wready,
    input  wire [ `CVH_DATA_W-1:0] s_axi_wdata,
    input  wire [ `CVH_STRB_W-1:0] s_axi_wstrb,
    output wire                    s_axi_bvalid,
    input  wire                    s_axi_bready,
    output wire [`CVH_IO_ID_W-1:0] s_axi_bid,
    output wire [             1:0] s_axi_bresp,

    // Line operations
    input  wire                          wr_tag_valid,
    input  wire [     `CVH_IO_TAG_W-1:0] wr_tag,
    output wire                          wr_op_valid,
    output wire [         `CVH_LA_W-1:0] wr_op_la,
    output wire [    $clog2(BURSTS)-1:0] wr_op_burst,
    output wire                          wr_op_hold,
    input  wire                          wr_ram_ren,
    input  wire [     `CVH_IO_TAG_W-1:0] wr_ram_raddr,
    output wire [`CVH_LINE_STRB_W-1:0]   wr_ram_strb,
    output wire [     `CVH_LINE_W-1:0]   wr_ram_data,

    // Completions and release of held operations
    input  wire                      wr_cpl_valid,
    input  wire [$clog2(BURSTS)-1:0] wr_cpl_burst,
    output reg                       unblock_valid_reg,
    output reg  [$clog2(BURSTS)-1:0] unblock_burst_reg
);

  localparam B_W = $clog2(BURSTS);
  localparam TAG_W = `CVH_IO_TAG_W;
  localparam TAGS = 1 << TAG_W;
  localparam ID_W = `CVH_IO_ID_W;
  localparam PAGE_W = 12;
  localparam LINE_W = `CVH_LINE_W;
  localparam LSTRB_W = `CVH_LINE_STRB_W;
  localparam BEAT_BYTES = `CVH_STRB_W;
  localparam OUT_W = TAG_W + 1;

  // ==========================================================================
  // Burst table
  // ==========================================================================

  reg  [    BURSTS-1:0] live_reg;
  reg  [    BURSTS-1:0] tail_reg;
  reg  [    BURSTS-1:0] blocked_reg;
  reg  [    BURSTS-1:0] assembled_reg;
  reg  [    BURSTS-1:0] responded_reg;
  reg  [    BURSTS-1:0] err_reg;
  reg  [      ID_W-1:0] id_reg        [0:BURSTS-1];
  reg  [ `CVH_PA_W-1:0] addr_reg      [0:BURSTS-1];
  reg  [           7:0] len_reg       [0:BURSTS-1];
  reg  [           2:0] size_reg      [0:BURSTS-1];
  reg  [           1:0] burst_reg     [0:BURSTS-1];
  reg  [       B_W-1:0] wait_reg      [0:BURSTS-1];
  reg  [     OUT_W-1:0] out_reg       [0:BURSTS-1];

  reg                   b_valid_reg;
  reg  [       B_W-1:0] b_entry_reg;
  reg  [      ID_W-1:0] b_id_reg;
  reg  [           1:0] b_resp_reg;

  wire                  b_take = b_valid_reg && s_axi_bready;

  // ==========================================================================
  // Address acceptance and same-ID chain
  // ==========================================================================

  wire wrap_len_ok = (s_axi_awlen == 8'd1) || (s_axi_awlen == 8'd3) ||
                     (s_axi_awlen == 8'd7) || (s_axi_awlen == 8'd15);

  // Bursts the port cannot serve are answered with SLVERR
  wire aw_err = (s_axi_awburst == `CVH_AXI_BURST_FIXED) || (s_axi_awburst == 2'b11) ||
                (s_axi_awsize > 3'd5) || ((s_axi_awburst == `CVH_AXI_BURST_WRAP) && !wrap_len_ok);

  reg     [B_W-1:0] alloc_idx;
  reg     [B_W-1:0] pred_idx;
  reg  [BURSTS-1:0] pred_match;

  always @* begin : p_alloc
    integer e;
    alloc_idx = {B_W{1'b0}};
    for (e = BURSTS - 1; e >= 0; e = e - 1) begin
      if (!live_reg[e]) alloc_idx = e[B_W-1:0];
    end
  end

  // The youngest live burst of the ID, unless it frees in this cycle
  always @* begin : p_pred
    integer e;
    pred_idx = {B_W{1'b0}};
    for (e = 0; e < BURSTS; e = e + 1) begin
      pred_match[e] = live_reg[e] && tail_reg[e] && (id_reg[e] == s_axi_awid) &&
                      !(b_take && (b_entry_reg == e[B_W-1:0]));
      if (pred_match[e]) pred_idx = pred_idx | e[B_W-1:0];
    end
  end

  assign s_axi_awready = init_done_all && !(&live_reg);

  wire aw_take = s_axi_awvalid && s_axi_awready;

  // Bursts in AW order for the W channel
  wire           order_empty;
  wire [B_W-1:0] head;
  wire           order_pop;

  /* verilator lint_off PINCONNECTEMPTY */
  cvh_fifo #(
      .WIDTH(B_W),
      .DEPTH(BURSTS)
  ) u_order_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (aw_take),
      .push_data(alloc_idx),
      .full     (),
      .pop      (order_pop),
      .pop_data (head),
      .empty    (order_empty),
      .count    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ==========================================================================
  // Line assembly from W beats
  // ==========================================================================

  wire [`CVH_PA_W-1:0] h_addr = addr_reg[head];
  wire [          7:0] h_len = len_reg[head];
  wire [          2:0] h_size = size_reg[head];
  wire [          1:0] h_burst = burst_reg[head];
  wire                 h_err = err_reg[head];

  reg                  wa_started_reg;
  reg  [ PAGE_W-1:0]   wa_ofs_reg;
  reg  [          7:0] wa_count_reg;
  reg  [   LINE_W-1:0] line_data_reg;
  reg  [  LSTRB_W-1:0] line_strb_reg;

  wire [ PAGE_W-1:0]   wa_ofs = wa_started_reg ? wa_ofs_reg : h_addr[PAGE_W-1:0];
  wire [          7:0] wa_count = wa_started_reg ? wa_count_reg : 8'd0;
  wire [ PAGE_W-1:0]   wa_next;
  wire [          4:0] lane_lo;
  wire [          4:0] lane_hi;

  /* verilator lint_off PINCONNECTEMPTY */
  cvh_iobridge_beat #(
      .PAGE_W(PAGE_W)
  ) u_beat (
      .addr        (wa_ofs),
      .size        (h_size),
      .len         (h_len),
      .burst       (h_burst),
      .line_step   (1'b0),
      .next_addr   (wa_next),
      .line_beats  (),
      .wrap_in_line(),
      .lane_lo     (lane_lo),
      .lane_hi     (lane_hi)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  wire wa_last = (wa_count == h_len);
  wire wa_line_end = wa_last || (wa_next[PAGE_W-1:6] != wa_ofs[PAGE_W-1:6]);

  // Strobes outside the lanes of the beat are ignored
  reg [BEAT_BYTES-1:0] lane_en;
  always @* begin : p_lanes
    integer j;
    for (j = 0; j < BEAT_BYTES; j = j + 1) begin
      lane_en[j] = (j[4:0] >= lane_lo) && (j[4:0] <= lane_hi);
    end
  end

  wire [BEAT_BYTES-1:0] beat_strb = s_axi_wstrb & lane_en;
  wire [   LSTRB_W-1:0] beat_strb_line = wa_ofs[5] ? {beat_strb, {BEAT_BYTES{1'b0}}} :
                                                     {{BEAT_BYTES{1'b0}}, beat_strb};
  wire [   LSTRB_W-1:0] merged_strb = line_strb_reg | beat_strb_line;
  reg  [    LINE_W-1:0] merged_data;
  always @* begin : p_merge
    integer b;
    for (b = 0; b < LSTRB_W; b = b + 1) begin
      merged_data[8*b+:8] = beat_strb_line[b] ? s_axi_wdata[8*(b%BEAT_BYTES)+:8] : line_data_reg[8*b+:8];
    end
  end

  // A tag is needed whenever a line ends, even one whose strobes are clear
  assign s_axi_wready = !order_empty && (h_err || !wa_line_end || wr_tag_valid);

  wire w_take = s_axi_wvalid && s_axi_wready;

  assign order_pop   = w_take && wa_last;
  assign wr_op_valid = w_take && !h_err && wa_line_end && (|merged_strb);
  assign wr_op_la    = {h_addr[`CVH_PA_W-1:PAGE_W], wa_ofs[PAGE_W-1:6]};
  assign wr_op_burst = head;
  assign wr_op_hold  = blocked_reg[head];

  always @(posedge clk) begin
    if (!rst_n) begin
      wa_started_reg <= 1'b0;
      line_strb_reg  <= {LSTRB_W{1'b0}};
    end else if (w_take) begin
      wa_started_reg <= !wa_last;
      line_strb_reg  <= wa_line_end ? {LSTRB_W{1'b0}} : merged_strb;
    end
  end

  always @(posedge clk) begin
    if (w_take) begin
      wa_ofs_reg    <= wa_next;
      wa_count_reg  <= wa_count + 8'd1;
      line_data_reg <= merged_data;
    end
  end

  // Line data by tag until issue
  wire [LSTRB_W+LINE_W-1:0] ram_rdata;

  cvh_ram_1r1w #(
      .WIDTH(LSTRB_W + LINE_W),
      .DEPTH(TAGS)
  ) u_line_ram (
      .clk  (clk),
      .wen  (wr_op_valid),
      .waddr(wr_tag),
      .wdata({merged_strb, merged_data}),
      .ren  (wr_ram_ren),
      .raddr(wr_ram_raddr),
      .rdata(ram_rdata)
  );

  assign wr_ram_strb = ram_rdata[LINE_W+:LSTRB_W];
  assign wr_ram_data = ram_rdata[LINE_W-1:0];

  // ==========================================================================
  // Responses
  // ==========================================================================

  reg [BURSTS-1:0] b_eligible;
  always @* begin : p_b_eligible
    integer e;
    for (e = 0; e < BURSTS; e = e + 1) begin
      b_eligible[e] = live_reg[e] && assembled_reg[e] && !blocked_reg[e] && !responded_reg[e] &&
                      (out_reg[e] == {OUT_W{1'b0}});
    end
  end

  wire              b_load = (!b_valid_reg || s_axi_bready) && (|b_eligible);
  wire [BURSTS-1:0] b_grant;
  wire [   B_W-1:0] b_grant_idx;

  /* verilator lint_off PINCONNECTEMPTY */
  cvh_rr_arb #(
      .N(BURSTS)
  ) u_b_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (b_eligible),
      .advance    (b_load),
      .grant_valid(),
      .grant      (b_grant),
      .grant_idx  (b_grant_idx)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  always @(posedge clk) begin
    if (!rst_n) begin
      b_valid_reg <= 1'b0;
    end else if (b_load) begin
      b_valid_reg <= 1'b1;
    end else if (b_take) begin
      b_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (b_load) begin
      b_entry_reg <= b_grant_idx;
      b_id_reg    <= id_reg[b_grant_idx];
      b_resp_reg  <= err_reg[b_grant_idx] ? `CVH_AXI_RESP_SLVERR : `CVH_AXI_RESP_OKAY;
    end
  end

  assign s_axi_bvalid = b_valid_reg;
  assign s_axi_bid    = b_id_reg;
  assign s_axi_bresp  = b_resp_reg;

  // Successor of the burst that frees
  reg [BURSTS-1:0] succ_match;
  reg [   B_W-1:0] succ_idx;
  always @* begin : p_succ
    integer e;
    succ_idx = {B_W{1'b0}};
    for (e = 0; e < BURSTS; e = e + 1) begin
      succ_match[e] = b_take && live_reg[e] && blocked_reg[e] && (wait_reg[e] == b_entry_reg);
      if (succ_match[e]) succ_idx = succ_idx | e[B_W-1:0];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      unblock_valid_reg <= 1'b0;
    end else begin
      unblock_valid_reg <= |succ_match;
    end
  end

  always @(posedge clk) begin
    unblock_burst_reg <= succ_idx;
  end

  // ==========================================================================
  // Burst table update
  // ==========================================================================

  wire op_made = wr_op_valid;

  always @(posedge clk) begin : p_table
    integer e;
    if (!rst_n) begin
      live_reg      <= {BURSTS{1'b0}};
      tail_reg      <= {BURSTS{1'b0}};
      blocked_reg   <= {BURSTS{1'b0}};
      assembled_reg <= {BURSTS{1'b0}};
      responded_reg <= {BURSTS{1'b0}};
      for (e = 0; e < BURSTS; e = e + 1) begin
        out_reg[e] <= {OUT_W{1'b0}};
      end
    end else begin
      for (e = 0; e < BURSTS; e = e + 1) begin
        if (aw_take && (alloc_idx == e[B_W-1:0])) begin
          live_reg[e]      <= 1'b1;
          tail_reg[e]      <= 1'b1;
          blocked_reg[e]   <= |pred_match;
          assembled_reg[e] <= 1'b0;
          responded_reg[e] <= 1'b0;
          out_reg[e]       <= {OUT_W{1'b0}};
        end else begin
          if (b_take && (b_entry_reg == e[B_W-1:0])) begin
            live_reg[e] <= 1'b0;
          end
          if (aw_take && pred_match[e]) begin
            tail_reg[e] <= 1'b0;
          end
          if (succ_match[e]) begin
            blocked_reg[e] <= 1'b0;
          end
          if (order_pop && (head == e[B_W-1:0])) begin
            assembled_reg[e] <= 1'b1;
          end
          if (b_load && b_grant[e]) begin
            responded_reg[e] <= 1'b1;
          end
          out_reg[e] <= out_reg[e] + {{(OUT_W - 1) {1'b0}}, op_made && (head == e[B_W-1:0])} -
                        {{(OUT_W - 1) {1'b0}}, wr_cpl_valid && (wr_cpl_burst == e[B_W-1:0])};
        end
      end
    end
  end

  always @(posedge clk) begin
    if (aw_take) begin
      id_reg[alloc_idx]    <= s_axi_awid;
      addr_reg[alloc_idx]  <= s_axi_awaddr;
      len_reg[alloc_idx]   <= s_axi_awlen;
      size_reg[alloc_idx]  <= s_axi_awsize;
      burst_reg[alloc_idx] <= s_axi_awburst;
      err_reg[alloc_idx]   <= aw_err;
      wait_reg[alloc_idx]  <= pred_idx;
    end
  end

endmodule
