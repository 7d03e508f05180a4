// ============================================================================
// cvh_iobridge.v
// I/O-coherent bridge from s_axi to the slices
// ============================================================================
`include "cvh_defs.vh"

module cvh_iobridge #(
    parameter BURSTS   = 16,
    parameter AR_DEPTH = 32
) (
    input wire clk,
    input wire rst_n,
    input wire init_done_all,

    // AXI4 slave
    input  wire                    s_axi_awvalid,
    output wire                    s_axi_awready,
    input  wire [`CVH_IO_ID_W-1:0] s_axi_awid,
    input  wire [   `CVH_PA_W-1:0] s_axi_awaddr,
    input  wire [             7:0] s_axi_awlen,
    input  wire [             2:0] s_axi_awsize,
    input  wire [             1:0] s_axi_awburst,
    input  wire                    s_axi_awlock,
    input  wire [             3:0] s_axi_awcache,
    input  wire [             2:0] s_axi_awprot,
    input  wire                    s_axi_wvalid,
    output wire                    s_axi_wready,
    input  wire [ `CVH_DATA_W-1:0] s_axi_wdata,
    input  wire [ `CVH_STRB_W-1:0] s_axi_wstrb,
    input  wire                    s_axi_wlast,
    output wire                    s_axi_bvalid,
    input  wire                    s_axi_bready,
    output wire [`CVH_IO_ID_W-1:0] s_axi_bid,
    output wire [             1:0] s_axi_bresp,
    input  wire                    s_axi_arvalid,
    output wire                    s_axi_arready,
    input  wire [`CVH_IO_ID_W-1:0] s_axi_arid,
    input  wire [   `CVH_PA_W-1:0] s_axi_araddr,
    input  wire [             7:0] s_axi_arlen,
    input  wire [             2:0] s_axi_arsize,
    input  wire [             1:0] s_axi_arburst,
    input  wire                    s_axi_arlock,
    input  wire [             3:0] s_axi_arcache,
    input  wire [             2:0] s_axi_arprot,
    output wire                    s_axi_rvalid,
    input  wire                    s_axi_rready,
    output wire [`CVH_IO_ID_W-1:0] s_axi_rid,
    output wire [ `CVH_DATA_W-1:0] s_axi_rdata,
    output wire [             1:0] s_axi_rresp,
    output wire                    s_axi_rlast,

    // Line operations, one port per slice
    output wire [                 `CVH_SLICES-1:0] io_req_valid,
    input  wire [                 `CVH_SLICES-1:0] io_req_ready,
    output wire [                 `CVH_SLICES-1:0] io_req_write,
    output wire [     `CVH_SLICES*`CVH_LA_W-1:0]   io_req_la,
    output wire [ `CVH_SLICES*`CVH_IO_TAG_W-1:0]   io_req_tag,
    output wire [`CVH_SLICES*`CVH_LINE_STRB_W-1:0] io_req_strb,
    output wire [    `CVH_SLICES*`CVH_LINE_W-1:0]  io_req_data,
    input  wire [                 `CVH_SLICES-1:0] io_cpl_valid,
    output wire [                 `CVH_SLICES-1:0] io_cpl_ready,
    input  wire [ `CVH_SLICES*`CVH_IO_TAG_W-1:0]   io_cpl_tag,
    input  wire [                 `CVH_SLICES-1:0] io_cpl_write,
    input  wire [                 `CVH_SLICES-1:0] io_cpl_beat,
    input  wire [    `CVH_SLICES*`CVH_DATA_W-1:0]  io_cpl_data,
    input  wire [                 `CVH_SLICES-1:0] io_cpl_poison
);

  localparam SLICES = `CVH_SLICES;
  localparam SLICE_W = `CVH_SLICE_W;
  localparam TAG_W = `CVH_IO_TAG_W;
  localparam TAGS = 1 << TAG_W;
  localparam LA_W = `CVH_LA_W;
  localparam LINE_W = `CVH_LINE_W;
  localparam LSTRB_W = `CVH_LINE_STRB_W;
  localparam DATA_W = `CVH_DATA_W;
  localparam B_W = $clog2(BURSTS);

  // Owning slice of a line
  function [SLICE_W-1:0] slice_of;
    input [LA_W-1:0] la;
    integer g;
    begin
      slice_of = la[SLICE_W-1:0];
      for (g = 0; g < 13; g = g + 1) begin
        slice_of = slice_of ^ la[3*g+3+:3];
      end
    end
  endfunction

  // ==========================================================================
  // Read and write paths
  // ==========================================================================

  wire                 rd_tag_valid;
  wire [    TAG_W-1:0] rd_tag;
  wire                 rd_op_valid;
  wire [     LA_W-1:0] rd_op_la;
  wire                 rd_retire_valid;
  wire [    TAG_W-1:0] rd_retire_tag;
  wire                 wr_tag_valid;
  wire [    TAG_W-1:0] wr_tag;
  wire                 wr_op_valid;
  wire [     LA_W-1:0] wr_op_la;
  wire [      B_W-1:0] wr_op_burst;
  wire                 wr_op_hold;
  wire                 wr_ram_ren;
  wire [    TAG_W-1:0] wr_ram_raddr;
  wire [  LSTRB_W-1:0] wr_ram_strb;
  wire [   LINE_W-1:0] wr_ram_data;
  wire                 wr_cpl_valid;
  wire [      B_W-1:0] wr_cpl_burst;
  wire                 unblock_valid;
  wire [      B_W-1:0] unblock_burst;
  wire                 rd_cpl0_valid;
  wire                 rd_cpl1_valid;

  reg                  cpl0_valid_reg;
  reg                  cpl0_write_reg;
  reg  [    TAG_W-1:0] cpl0_tag_reg;
  reg  [   DATA_W-1:0] cpl0_data_reg;
  reg                  cpl0_poison_reg;
  reg                  cpl1_valid_reg;
  reg  [    TAG_W-1:0] cpl1_tag_reg;
  reg  [   DATA_W-1:0] cpl1_data_reg;
  reg                  cpl1_poison_reg;

  cvh_iobridge_wr #(
      .BURSTS(BURSTS)
  ) u_wr (
      .clk              (clk),
      .rst_n            (rst_n),
      .init_done_all    (init_done_all),
      .s_axi_awvalid    (s_axi_awvalid),
      .s_axi_awready    (s_axi_awready),
      .s_axi_awid       (s_axi_awid),
      .s_axi_awaddr     (s_axi_awaddr),
      .s_axi_awlen      (s_axi_awlen),
      .s_axi_awsize     (s_axi_awsize),
      .s_axi_awburst    (s_axi_awburst),
      .s_axi_wvalid     (s_axi_wvalid),
      .s_axi_wready     (s_axi_wready),
      .s_axi_wdata      (s_axi_wdata),
      .s_axi_wstrb      (s_axi_wstrb),
      .s_axi_bvalid     (s_axi_bvalid),
      .s_axi_bready     (s_axi_bready),
      .s_axi_bid        (s_axi_bid),
      .s_axi_bresp      (s_axi_bresp),
      .wr_tag_valid     (wr_tag_valid),
      .wr_tag           (wr_tag),
      .wr_op_valid      (wr_op_valid),
      .wr_op_la         (wr_op_la),
      .wr_op_burst      (wr_op_burst),
      .wr_op_hold       (wr_op_hold),
      .wr_ram_ren       (wr_ram_ren),
      .wr_ram_raddr     (wr_ram_raddr),
      .wr_ram_strb      (wr_ram_strb),
      .wr_ram_data      (wr_ram_data),
      .wr_cpl_valid     (wr_cpl_valid),
      .wr_cpl_burst     (wr_cpl_burst),
      .unblock_valid_reg(unblock_valid),
      .unblock_burst_reg(unblock_burst)
  );

  cvh_iobridge_rd #(
      .AR_DEPTH(AR_DEPTH)
  ) u_rd (
      .clk            (clk),
      .rst_n          (rst_n),
      .init_done_all  (init_done_all),
      .s_axi_arvalid  (s_axi_arvalid),
      .s_axi_arready  (s_axi_arready),
      .s_axi_arid     (s_axi_arid),
      .s_axi_araddr   (s_axi_araddr),
      .s_axi_arlen    (s_axi_arlen),
      .s_axi_arsize   (s_axi_arsize),
      .s_axi_arburst  (s_axi_arburst),
      .s_axi_rvalid   (s_axi_rvalid),
      .s_axi_rready   (s_axi_rready),
      .s_axi_rid      (s_axi_rid),
      .s_axi_rdata    (s_axi_rdata),
      .s_axi_rresp    (s_axi_rresp),
      .s_axi_rlast    (s_axi_rlast),
      .rd_tag_valid   (rd_tag_valid),
      .rd_tag         (rd_tag),
      .rd_op_valid    (rd_op_valid),
      .rd_op_la       (rd_op_la),
      .rd_retire_valid(rd_retire_valid),
      .rd_retire_tag  (rd_retire_tag),
      .cpl0_valid     (rd_cpl0_valid),
      .cpl0_tag       (cpl0_tag_reg),
      .cpl0_data      (cpl0_data_reg),
      .cpl0_poison    (cpl0_poison_reg),
      .cpl1_valid     (rd_cpl1_valid),
      .cpl1_tag       (cpl1_tag_reg),
      .cpl1_data      (cpl1_data_reg),
      .cpl1_poison    (cpl1_poison_reg)
  );

  // ==========================================================================
  // Tag table
  // ==========================================================================

  reg [   TAGS-1:0] busy_reg;
  reg [   TAGS-1:0] pending_reg;
  reg [   TAGS-1:0] hold_reg;
  reg [   TAGS-1:0] write_reg;
  reg [   LA_W-1:0] la_reg       [0:TAGS-1];
  reg [ SLICES-1:0] slice_reg    [0:TAGS-1];
  reg [    B_W-1:0] burst_reg    [0:TAGS-1];

  // Offers: lowest free tag to reads, highest to writes
  reg     [TAG_W-1:0] low_free;
  reg     [TAG_W-1:0] high_free;
  always @* begin : p_free_tags
    integer t;
    low_free  = {TAG_W{1'b0}};
    high_free = {TAG_W{1'b0}};
    for (t = TAGS - 1; t >= 0; t = t - 1) begin
      if (!busy_reg[t]) low_free = t[TAG_W-1:0];
    end
    for (t = 0; t < TAGS; t = t + 1) begin
      if (!busy_reg[t]) high_free = t[TAG_W-1:0];
    end
  end

  // Reads take a tag only while two are free, so both offers can be used at once
  assign wr_tag_valid = !(&busy_reg);
  assign wr_tag       = high_free;
  assign rd_tag_valid = wr_tag_valid && (low_free != high_free);
  assign rd_tag       = low_free;

  wire [SLICE_W-1:0] rd_op_slice = slice_of(rd_op_la);
  wire [SLICE_W-1:0] wr_op_slice = slice_of(wr_op_la);

  // ==========================================================================
  // Issue: one line operation per cycle to a slice with a free slot
  // ==========================================================================

  reg  [       SLICES-1:0] slot_valid_reg;
  reg  [       SLICES-1:0] slot_write_reg;
  reg  [         LA_W-1:0] slot_la_reg      [0:SLICES-1];
  reg  [        TAG_W-1:0] slot_tag_reg     [0:SLICES-1];
  reg  [      LSTRB_W-1:0] slot_strb_reg    [0:SLICES-1];
  reg  [       LINE_W-1:0] slot_data_reg    [0:SLICES-1];

  reg                      iss_valid_reg;
  reg  [        TAG_W-1:0] iss_tag_reg;
  reg                      iss_write_reg;
  reg  [      SLICE_W-1:0] iss_slice_reg;
  reg  [         LA_W-1:0] iss_la_reg;

  reg  [       SLICES-1:0] slice_free;
  reg  [         TAGS-1:0] iss_req;

  // The slot of the previous pick loads in this cycle, so it is not offered
  always @* begin : p_iss_req
    integer k;
    integer t;
    for (k = 0; k < SLICES; k = k + 1) begin
      slice_free[k] = (!slot_valid_reg[k] || io_req_ready[k]) &&
                      !(iss_valid_reg && (iss_slice_reg == k[SLICE_W-1:0]));
    end
    for (t = 0; t < TAGS; t = t + 1) begin
      iss_req[t] = pending_reg[t] && !hold_reg[t] && (|(slice_reg[t] & slice_free));
    end
  end

  wire             iss_grant_valid;
  wire [TAGS-1:0]  iss_grant;
  wire [TAG_W-1:0] iss_grant_idx;

  cvh_rr_arb #(
      .N(TAGS)
  ) u_iss_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (iss_req),
      .advance    (iss_grant_valid),
      .grant_valid(iss_grant_valid),
      .grant      (iss_grant),
      .grant_idx  (iss_grant_idx)
  );

  reg [SLICE_W-1:0] grant_slice;
  always @* begin : p_grant_slice
    integer k;
    grant_slice = {SLICE_W{1'b0}};
    for (k = 0; k < SLICES; k = k + 1) begin
      if (slice_reg[iss_grant_idx][k]) grant_slice = grant_slice | k[SLICE_W-1:0];
    end
  end

  assign wr_ram_ren   = iss_grant_valid;
  assign wr_ram_raddr = iss_grant_idx;

  always @(posedge clk) begin
    if (!rst_n) begin
      iss_valid_reg <= 1'b0;
    end else begin
      iss_valid_reg <= iss_grant_valid;
    end
  end

  always @(posedge clk) begin
    if (iss_grant_valid) begin
      iss_tag_reg   <= iss_grant_idx;
      iss_write_reg <= write_reg[iss_grant_idx];
      iss_slice_reg <= grant_slice;
      iss_la_reg    <= la_reg[iss_grant_idx];
    end
  end

  // Slots; the line RAM output is valid only in the cycle after the pick
  always @(posedge clk) begin : p_slot_valid
    integer k;
    if (!rst_n) begin
      slot_valid_reg <= {SLICES{1'b0}};
    end else begin
      for (k = 0; k < SLICES; k = k + 1) begin
        if (iss_valid_reg && (iss_slice_reg == k[SLICE_W-1:0])) begin
          slot_valid_reg[k] <= 1'b1;
        end else if (io_req_ready[k]) begin
          slot_valid_reg[k] <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin : p_slot_fields
    integer k;
    for (k = 0; k < SLICES; k = k + 1) begin
      if (iss_valid_reg && (iss_slice_reg == k[SLICE_W-1:0])) begin
        slot_write_reg[k] <= iss_write_reg;
        slot_la_reg[k]    <= iss_la_reg;
        slot_tag_reg[k]   <= iss_tag_reg;
        slot_strb_reg[k]  <= iss_write_reg ? wr_ram_strb : {LSTRB_W{1'b0}};
        slot_data_reg[k]  <= wr_ram_data;
      end
    end
  end

  genvar s;
  generate
    for (s = 0; s < SLICES; s = s + 1) begin : g_slot
      assign io_req_valid[s]                   = slot_valid_reg[s];
      assign io_req_write[s]                   = slot_write_reg[s];
      assign io_req_la[s*LA_W+:LA_W]           = slot_la_reg[s];
      assign io_req_tag[s*TAG_W+:TAG_W]        = slot_tag_reg[s];
      assign io_req_strb[s*LSTRB_W+:LSTRB_W]   = slot_strb_reg[s];
      assign io_req_data[s*LINE_W+:LINE_W]     = slot_data_reg[s];
    end
  endgenerate

  // ==========================================================================
  // Completions: a beat 0 or write lane and a beat 1 lane, registered
  // ==========================================================================

  wire [ SLICES-1:0] cpl0_req = io_cpl_valid & (io_cpl_write | ~io_cpl_beat);
  wire [ SLICES-1:0] cpl1_req = io_cpl_valid & ~io_cpl_write & io_cpl_beat;
  wire               cpl0_grant_valid;
  wire [ SLICES-1:0] cpl0_grant;
  wire [SLICE_W-1:0] cpl0_idx;
  wire               cpl1_grant_valid;
  wire [ SLICES-1:0] cpl1_grant;
  wire [SLICE_W-1:0] cpl1_idx;

  cvh_rr_arb #(
      .N(SLICES)
  ) u_cpl0_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (cpl0_req),
      .advance    (cpl0_grant_valid),
      .grant_valid(cpl0_grant_valid),
      .grant      (cpl0_grant),
      .grant_idx  (cpl0_idx)
  );

  cvh_rr_arb #(
      .N(SLICES)
  ) u_cpl1_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (cpl1_req),
      .advance    (cpl1_grant_valid),
      .grant_valid(cpl1_grant_valid),
      .grant      (cpl1_grant),
      .grant_idx  (cpl1_idx)
  );

  assign io_cpl_ready = cpl0_grant | cpl1_grant;

  always @(posedge clk) begin
    if (!rst_n) begin
      cpl0_valid_reg <= 1'b0;
      cpl1_valid_reg <= 1'b0;
    end else begin
      cpl0_valid_reg <= cpl0_grant_valid;
      cpl1_valid_reg <= cpl1_grant_valid;
    end
  end

  always @(posedge clk) begin
    if (cpl0_grant_valid) begin
      cpl0_write_reg  <= io_cpl_write[cpl0_idx];
      cpl0_tag_reg    <= io_cpl_tag[cpl0_idx*TAG_W+:TAG_W];
      cpl0_data_reg   <= io_cpl_data[cpl0_idx*DATA_W+:DATA_W];
      cpl0_poison_reg <= io_cpl_poison[cpl0_idx];
    end
    if (cpl1_grant_valid) begin
      cpl1_tag_reg    <= io_cpl_tag[cpl1_idx*TAG_W+:TAG_W];
      cpl1_data_reg   <= io_cpl_data[cpl1_idx*DATA_W+:DATA_W];
      cpl1_poison_reg <= io_cpl_poison[cpl1_idx];
    end
  end

  assign wr_cpl_valid  = cpl0_valid_reg && cpl0_write_reg;
  assign wr_cpl_burst  = burst_reg[cpl0_tag_reg];
  assign rd_cpl0_valid = cpl0_valid_reg && !cpl0_write_reg;
  assign rd_cpl1_valid = cpl1_valid_reg;

  // ==========================================================================
  // Tag table update
  // ==========================================================================

  always @(posedge clk) begin : p_tag_table
    integer t;
    if (!rst_n) begin
      busy_reg    <= {TAGS{1'b0}};
      pending_reg <= {TAGS{1'b0}};
      hold_reg    <= {TAGS{1'b0}};
      write_reg   <= {TAGS{1'b0}};
    end else begin
      for (t = 0; t < TAGS; t = t + 1) begin
        if (rd_op_valid && (rd_tag == t[TAG_W-1:0])) begin
          busy_reg[t]    <= 1'b1;
          pending_reg[t] <= 1'b1;
          hold_reg[t]    <= 1'b0;
          write_reg[t]   <= 1'b0;
        end else if (wr_op_valid && (wr_tag == t[TAG_W-1:0])) begin
          busy_reg[t]    <= 1'b1;
          pending_reg[t] <= 1'b1;
          hold_reg[t]    <= wr_op_hold;
          write_reg[t]   <= 1'b1;
        end else begin
          if (iss_grant[t]) begin
            pending_reg[t] <= 1'b0;
          end
          if (unblock_valid && (burst_reg[t] == unblock_burst)) begin
            hold_reg[t] <= 1'b0;
          end
          if (wr_cpl_valid && (cpl0_tag_reg == t[TAG_W-1:0])) begin
            busy_reg[t] <= 1'b0;
          end
          if (rd_retire_valid && (rd_retire_tag == t[TAG_W-1:0])) begin
            busy_reg[t] <= 1'b0;
          end
        end
      end
    end
  end

  always @(posedge clk) begin : p_tag_fields
    integer t;
    for (t = 0; t < TAGS; t = t + 1) begin
      if (rd_op_valid && (rd_tag == t[TAG_W-1:0])) begin
        la_reg[t]    <= rd_op_la;
        slice_reg[t] <= {{(SLICES - 1) {1'b0}}, 1'b1} << rd_op_slice;
      end else if (wr_op_valid && (wr_tag == t[TAG_W-1:0])) begin
        la_reg[t]    <= wr_op_la;
        slice_reg[t] <= {{(SLICES - 1) {1'b0}}, 1'b1} << wr_op_slice;
        burst_reg[t] <= wr_op_burst;
      end
    end
  end

  // verilator lint_off UNUSEDSIGNAL
  // AxLOCK, AxCACHE and AxPROT do not change how an access is served, and
  // WLAST is implied by the burst length.
  wire unused_axi = &{
    1'b0,
    s_axi_awlock,
    s_axi_awcache,
    s_axi_awprot,
    s_axi_wlast,
    s_axi_arlock,
    s_axi_arcache,
    s_axi_arprot
  };
  // verilator lint_on UNUSEDSIGNAL

endmodule
