// ============================================================================
// cvh_iobridge_rd.v
// I/O bridge read path and reorder buffer
// ============================================================================
`include "cvh_defs.vh"

module cvh_iobridge_rd #(
    parameter AR_DEPTH = 32
) (
    input wire clk,
    input wire rst_n,
    input wire init_done_all,

    // AXI read channels
    input  wire                    s_axi_arvalid,
    output wire                    s_axi_arready,
    input  wire [`CVH_IO_ID_W-1:0] s_axi_arid,
    input  wire [   `CVH_PA_W-1:0] s_axi_araddr,
    input  wire [             7:0] s_axi_arlen,
    input  wire [             2:0] s_axi_arsize,
    input  wire [             1:0] s_axi_arburst,
    output wire                    s_axi_rvalid,
    input  wire                    s_axi_rready,
    output wire [`CVH_IO_ID_W-1:0] s_axi_rid,
    output wire [ `CVH_DATA_W-1:0] s_axi_rdata,
    output wire [             1:0] s_axi_rresp,
    output wire                    s_axi_rlast,

    // Line operations
    input  wire                     rd_tag_valid,
    input  wire [`CVH_IO_TAG_W-1:0] rd_tag,
    output wire                     rd_op_valid,
    output wire [    `CVH_LA_W-1:0] rd_op_la,
    output wire                     rd_retire_valid,
    output wire [`CVH_IO_TAG_W-1:0] rd_retire_tag,

    // Completion beats, one lane per half line
    input wire                     cpl0_valid,
    input wire [`CVH_IO_TAG_W-1:0] cpl0_tag,
    input wire [  `CVH_DATA_W-1:0] cpl0_data,
    input wire                     cpl0_poison,
    input wire                     cpl1_valid,
    input wire [`CVH_IO_TAG_W-1:0] cpl1_tag,
    input wire [  `CVH_DATA_W-1:0] cpl1_data,
    input wire                     cpl1_poison
);

  localparam TAG_W = `CVH_IO_TAG_W;
  localparam TAGS = 1 << TAG_W;
  localparam ID_W = `CVH_IO_ID_W;
  localparam PAGE_W = 12;
  localparam AR_W = 1 + 2 + 3 + 8 + `CVH_PA_W + ID_W;
  localparam RET_W = 1 + 2 + 3 + 8 + PAGE_W + ID_W;
  localparam ROW_W = `CVH_DATA_W + 1;
  localparam OUT_W = ID_W + `CVH_DATA_W + 2 + 1;
  localparam OUT_DEPTH = 2;

  // ==========================================================================
  // Address acceptance
  // ==========================================================================

  wire split_full;
  wire split_empty;
  wire ret_full;
  wire ret_empty;

  wire wrap_len_ok = (s_axi_arlen == 8'd1) || (s_axi_arlen == 8'd3) ||
                     (s_axi_arlen == 8'd7) || (s_axi_arlen == 8'd15);

  // Bursts the port cannot serve are answered with SLVERR
  wire ar_err = (s_axi_arburst == `CVH_AXI_BURST_FIXED) || (s_axi_arburst == 2'b11) ||
                (s_axi_arsize > 3'd5) || ((s_axi_arburst == `CVH_AXI_BURST_WRAP) && !wrap_len_ok);

  assign s_axi_arready = init_done_all && !split_full && !ret_full;

  wire            ar_take = s_axi_arvalid && s_axi_arready;
  wire [ AR_W-1:0] ar_entry = {ar_err, s_axi_arburst, s_axi_arsize, s_axi_arlen, s_axi_araddr, s_axi_arid};

  // The return walker needs only the offset in the page
  wire [RET_W-1:0] ret_entry = {ar_err, s_axi_arburst, s_axi_arsize, s_axi_arlen,
                                s_axi_araddr[PAGE_W-1:0], s_axi_arid};

  wire [AR_W-1:0] split_head;
  wire [RET_W-1:0] ret_head;
  wire            split_pop;
  wire            ret_pop;

  /* verilator lint_off PINCONNECTEMPTY */
  cvh_fifo #(
      .WIDTH(AR_W),
      .DEPTH(4)
  ) u_split_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (ar_take),
      .push_data(ar_entry),
      .full     (split_full),
      .pop      (split_pop),
      .pop_data (split_head),
      .empty    (split_empty),
      .count    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  /* verilator lint_off PINCONNECTEMPTY */
  cvh_fifo #(
      .WIDTH(RET_W),
      .DEPTH(AR_DEPTH)
  ) u_ret_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (ar_take),
      .push_data(ret_entry),
      .full     (ret_full),
      .pop      (ret_pop),
      .pop_data (ret_head),
      .empty    (ret_empty),
      .count    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ==========================================================================
  // Splitter: one line operation per cycle
  // ==========================================================================

  wire                 sp_err = split_head[AR_W-1];
  wire [          1:0] sp_burst = split_head[AR_W-2-:2];
  wire [          2:0] sp_size = split_head[AR_W-4-:3];
  wire [          7:0] sp_len = split_head[AR_W-7-:8];
  wire [`CVH_PA_W-1:0] sp_addr = split_head[ID_W+:`CVH_PA_W];

  reg                  sp_started_reg;
  reg  [ PAGE_W-1:0]   sp_ofs_reg;
  reg  [          8:0] sp_left_reg;

  wire [ PAGE_W-1:0]   sp_ofs = sp_started_reg ? sp_ofs_reg : sp_addr[PAGE_W-1:0];
  wire [          8:0] sp_left = sp_started_reg ? sp_left_reg : {1'b0, sp_len} + 9'd1;
  wire [ PAGE_W-1:0]   sp_next;
  wire [          6:0] sp_line_beats;
  wire                 sp_wrap_in_line;

  /* verilator lint_off PINCONNECTEMPTY */
  cvh_iobridge_beat #(
      .PAGE_W(PAGE_W)
  ) u_split_beat (
      .addr        (sp_ofs),
      .size        (sp_size),
      .len         (sp_len),
      .burst       (sp_burst),
      .line_step   (1'b1),
      .next_addr   (sp_next),
      .line_beats  (sp_line_beats),
      .wrap_in_line(sp_wrap_in_line),
      .lane_lo     (),
      .lane_hi     ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  wire [8:0] sp_run = (sp_wrap_in_line || ({2'b00, sp_line_beats} >= sp_left)) ?
                      sp_left : {2'b00, sp_line_beats};
  wire       sp_done = (sp_run == sp_left);
  wire       sp_fire = !split_empty && (sp_err || rd_tag_valid);

  assign split_pop   = sp_fire && (sp_err || sp_done);
  assign rd_op_valid = sp_fire && !sp_err;
  assign rd_op_la    = {sp_addr[`CVH_PA_W-1:PAGE_W], sp_ofs[PAGE_W-1:6]};

  always @(posedge clk) begin
    if (!rst_n) begin
      sp_started_reg <= 1'b0;
    end else if (sp_fire) begin
      sp_started_reg <= !split_pop;
    end
  end

  always @(posedge clk) begin
    if (sp_fire) begin
      sp_ofs_reg  <= sp_next;
      sp_left_reg <= sp_left - sp_run;
    end
  end

  // ==========================================================================
  // Tags in issue order
  // ==========================================================================

  wire             order_empty;
  wire [TAG_W-1:0] order_head;
  wire             order_pop;

  /* verilator lint_off PINCONNECTEMPTY */
  cvh_fifo #(
      .WIDTH(TAG_W),
      .DEPTH(TAGS)
  ) u_order_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (rd_op_valid),
      .push_data(rd_tag),
      .full     (),
      .pop      (order_pop),
      .pop_data (order_head),
      .empty    (order_empty),
      .count    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ==========================================================================
  // Reorder buffer: one RAM per half line, rows by tag
  // ==========================================================================

  reg  [   TAGS-1:0] done0_reg;
  reg  [   TAGS-1:0] done1_reg;
  wire               rob_ren;
  wire [  TAG_W-1:0] rob_raddr;
  wire [  ROW_W-1:0] rob0_rdata;
  wire [  ROW_W-1:0] rob1_rdata;

  cvh_ram_1r1w #(
      .WIDTH(ROW_W),
      .DEPTH(TAGS)
  ) u_rob0 (
      .clk  (clk),
      .wen  (cpl0_valid),
      .waddr(cpl0_tag),
      .wdata({cpl0_poison, cpl0_data}),
      .ren  (rob_ren),
      .raddr(rob_raddr),
      .rdata(rob0_rdata)
  );

  cvh_ram_1r1w #(
      .WIDTH(ROW_W),
      .DEPTH(TAGS)
  ) u_rob1 (
      .clk  (clk),
      .wen  (cpl1_valid),
      .waddr(cpl1_tag),
      .wdata({cpl1_poison, cpl1_data}),
      .ren  (rob_ren),
      .raddr(rob_raddr),
      .rdata(rob1_rdata)
  );

  // ==========================================================================
  // Return walker: one beat per cycle in acceptance order
  // ==========================================================================

  wire [   ID_W-1:0] rt_id = ret_head[ID_W-1:0];
  wire               rt_err = ret_head[RET_W-1];
  wire [        1:0] rt_burst = ret_head[RET_W-2-:2];
  wire [        2:0] rt_size = ret_head[RET_W-4-:3];
  wire [        7:0] rt_len = ret_head[RET_W-7-:8];
  wire [PAGE_W-1:0]  rt_start = ret_head[ID_W+:PAGE_W];

  reg                rt_started_reg;
  reg  [PAGE_W-1:0]  rt_ofs_reg;
  reg  [        7:0] rt_count_reg;

  wire [PAGE_W-1:0]  rt_ofs = rt_started_reg ? rt_ofs_reg : rt_start;
  wire [        7:0] rt_count = rt_started_reg ? rt_count_reg : 8'd0;
  wire [PAGE_W-1:0]  rt_next;

  /* verilator lint_off PINCONNECTEMPTY */
  cvh_iobridge_beat #(
      .PAGE_W(PAGE_W)
  ) u_ret_beat (
      .addr        (rt_ofs),
      .size        (rt_size),
      .len         (rt_len),
      .burst       (rt_burst),
      .line_step   (1'b0),
      .next_addr   (rt_next),
      .line_beats  (),
      .wrap_in_line(),
      .lane_lo     (),
      .lane_hi     ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  wire       rt_last = (rt_count == rt_len);
  wire       rt_line_end = rt_last || (rt_next[PAGE_W-1:6] != rt_ofs[PAGE_W-1:6]);
  wire       rt_half = rt_ofs[5];

  // A slice always returns both halves, so the tag is retired only once both are in
  wire       rt_both = done0_reg[order_head] && done1_reg[order_head];
  wire       rt_half_done = rt_half ? done1_reg[order_head] : done0_reg[order_head];
  wire       rt_data_ok = rt_err || (!order_empty && rt_half_done && (!rt_line_end || rt_both));

  // Output queue with room for the beat in the RAM read
  wire       out_empty;
  wire [1:0] out_count;
  wire       out_pop = s_axi_rvalid && s_axi_rready;
  reg        pipe_valid_reg;
  wire [2:0] out_used = {1'b0, out_count} + {2'b00, pipe_valid_reg};
  wire       out_room = (out_used < OUT_DEPTH) || ((out_used == OUT_DEPTH) && out_pop);

  wire       rt_fire = !ret_empty && rt_data_ok && out_room;

  assign ret_pop         = rt_fire && rt_last;
  assign order_pop       = rt_fire && !rt_err && rt_line_end;
  assign rd_retire_valid = order_pop;
  assign rd_retire_tag   = order_head;
  assign rob_ren         = rt_fire && !rt_err;
  assign rob_raddr       = order_head;

  always @(posedge clk) begin
    if (!rst_n) begin
      rt_started_reg <= 1'b0;
    end else if (rt_fire) begin
      rt_started_reg <= !rt_last;
    end
  end

  always @(posedge clk) begin
    if (rt_fire) begin
      rt_ofs_reg   <= rt_next;
      rt_count_reg <= rt_count + 8'd1;
    end
  end

  // Completed halves
  always @(posedge clk) begin
    if (!rst_n) begin
      done0_reg <= {TAGS{1'b0}};
      done1_reg <= {TAGS{1'b0}};
    end else begin
      done0_reg <= (done0_reg & ~({{(TAGS - 1) {1'b0}}, order_pop} << order_head)) |
                   ({{(TAGS - 1) {1'b0}}, cpl0_valid} << cpl0_tag);
      done1_reg <= (done1_reg & ~({{(TAGS - 1) {1'b0}}, order_pop} << order_head)) |
                   ({{(TAGS - 1) {1'b0}}, cpl1_valid} << cpl1_tag);
    end
  end

  // ==========================================================================
  // RAM read stage and R output
  // ==========================================================================

  reg            pipe_err_reg;
  reg            pipe_half_reg;
  reg            pipe_last_reg;
  reg [ID_W-1:0] pipe_id_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      pipe_valid_reg <= 1'b0;
    end else begin
      pipe_valid_reg <= rt_fire;
    end
  end

  always @(posedge clk) begin
    if (rt_fire) begin
      pipe_err_reg  <= rt_err;
      pipe_half_reg <= rt_half;
      pipe_last_reg <= rt_last;
      pipe_id_reg   <= rt_id;
    end
  end

  wire [ROW_W-1:0] pipe_row = pipe_half_reg ? rob1_rdata : rob0_rdata;
  wire             pipe_poison = pipe_row[ROW_W-1];
  wire [      1:0] pipe_resp = (pipe_err_reg || pipe_poison) ? `CVH_AXI_RESP_SLVERR : `CVH_AXI_RESP_OKAY;
  wire [`CVH_DATA_W-1:0] pipe_data = pipe_err_reg ? {`CVH_DATA_W{1'b0}} : pipe_row[`CVH_DATA_W-1:0];
  wire [OUT_W-1:0] out_head;

  /* verilator lint_off PINCONNECTEMPTY */
  cvh_fifo #(
      .WIDTH(OUT_W),
      .DEPTH(OUT_DEPTH)
  ) u_out_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (pipe_valid_reg),
      .push_data({pipe_id_reg, pipe_data, pipe_resp, pipe_last_reg}),
      .full     (),
      .pop      (out_pop),
      .pop_data (out_head),
      .empty    (out_empty),
      .count    (out_count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign s_axi_rvalid = !out_empty;
  assign s_axi_rid    = out_head[OUT_W-1-:ID_W];
  assign s_axi_rdata  = out_head[3+:`CVH_DATA_W];
  assign s_axi_rresp  = out_head[2:1];
  assign s_axi_rlast  = out_head[0];

endmodule
