// ============================================================================
// cvh_dsend.v
// CompData sender from the line buffer
// ============================================================================
`include "cvh_defs.vh"

module cvh_dsend #(
    parameter TRACKERS  = 64,
    parameter LINE_BUFS = 64
) (
    input  wire                               clk,
    input  wire                               rst_n,
    // Line buffer requests and fields
    input  wire [              LINE_BUFS-1:0] lb_data_req,
    input  wire [  LINE_BUFS*`CVH_CORE_W-1:0] lb_src,
    input  wire [   LINE_BUFS*`CVH_TXN_W-1:0] lb_txn,
    input  wire [LINE_BUFS*`CVH_GSTATE_W-1:0] lb_gstate,
    // Tracker fields for AtomicData
    input  wire [   TRACKERS*`CVH_CORE_W-1:0] trk_src,
    input  wire [    TRACKERS*`CVH_TXN_W-1:0] trk_txn,
    // Line buffer read
    output wire                               lb_rd_valid,
    output wire [        $clog2(LINE_BUFS):0] lb_rd_row,
    input  wire                               lb_rd_data_valid,
    input  wire [            `CVH_DATA_W-1:0] lb_rd_data,
    input  wire                               lb_rd_poison,
    // Outbound data channel
    output wire                               m_dat_valid,
    input  wire                               m_dat_ready,
    output wire [         `CVH_MDAT_OP_W-1:0] m_dat_opcode,
    output wire [            `CVH_CORE_W-1:0] m_dat_tgt,
    output wire [             `CVH_TXN_W-1:0] m_dat_txn,
    output wire [            `CVH_HTID_W-1:0] m_dat_htid,
    output wire [           `CVH_STATE_W-1:0] m_dat_state,
    output wire                               m_dat_beat,
    output wire [            `CVH_DATA_W-1:0] m_dat_data,
    output wire                               m_dat_poison,
    // Service report
    output wire                         data_sent_valid,
    output wire [$clog2(LINE_BUFS)-1:0] data_sent_buf,
    // AtomicData, and a hold on new picks while the line buffer is lent out
    input  wire                               pick_hold,
    input  wire                               at_valid,
    output wire                               at_ready,
    input  wire [       $clog2(TRACKERS)-1:0] at_trk,
    input  wire [            `CVH_DATA_W-1:0] at_data,
    input  wire                               at_poison,
    // AtomicData accepted on m_dat
    output wire                               at_sent_valid,
    output wire [       $clog2(TRACKERS)-1:0] at_sent_trk
);

  localparam TRK_W = $clog2(TRACKERS);
  localparam SKID_DEPTH = 4;
  localparam SKID_CNT_W = $clog2(SKID_DEPTH + 1);
  localparam LB_W = $clog2(LINE_BUFS);
  // The index field carries the buffer of CompData or the tracker of AtomicData
  localparam IDX_W = (LB_W > TRK_W) ? LB_W : TRK_W;
  localparam HDR_W = IDX_W + 1 + `CVH_CORE_W + `CVH_TXN_W + `CVH_GSTATE_W;
  localparam BEAT_W = HDR_W + 1 + `CVH_DATA_W;
  localparam [LINE_BUFS-1:0] LB_ONE = {{(LINE_BUFS - 1) {1'b0}}, 1'b1};

  // --------------------------------------------------------------------------
  // Pick
  // --------------------------------------------------------------------------
  reg  [ LINE_BUFS-1:0] busy_reg;
  reg                   second_reg;
  reg  [      LB_W-1:0] second_buf_reg;
  reg                   ram_valid_reg;
  reg  [      LB_W-1:0] ram_buf_reg;
  reg                   ram_beat_reg;
  reg                   dec_valid_reg;
  reg  [     HDR_W-1:0] dec_hdr_reg;
  reg                   out_valid_reg;
  wire [SKID_CNT_W-1:0] skid_count;
  wire [ LINE_BUFS-1:0] grant;
  wire [      LB_W-1:0] grant_idx;
  wire                  grant_valid;

  // Every beat already committed downstream, plus the two of a new pick, must fit
  wire [SKID_CNT_W-1:0] ram_beat = {{(SKID_CNT_W - 1) {1'b0}}, ram_valid_reg};
  wire [SKID_CNT_W-1:0] dec_beat = {{(SKID_CNT_W - 1) {1'b0}}, dec_valid_reg};
  wire [SKID_CNT_W-1:0] out_beat = {{(SKID_CNT_W - 1) {1'b0}}, out_valid_reg};
  wire [SKID_CNT_W-1:0] pipe_beats = ram_beat + dec_beat + out_beat;
  wire [  SKID_CNT_W:0] committed = {1'b0, skid_count} + {1'b0, pipe_beats};
  wire                  room = (committed <= SKID_DEPTH - 1);

  // No new pick while AtomicData waits, so the beats ahead of it drain
  wire                  pick = grant_valid && room && !second_reg && !pick_hold && !at_valid;

  cvh_rr_arb #(
      .N(LINE_BUFS)
  ) u_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (lb_data_req & ~busy_reg),
      .advance    (pick),
      .grant_valid(grant_valid),
      .grant      (grant),
      .grant_idx  (grant_idx)
  );

  // The first row read leaves straight from the arbiter to meet the CompData latency.
  assign lb_rd_valid = pick || second_reg;
  assign lb_rd_row   = second_reg ? {second_buf_reg, 1'b1} : {grant_idx, 1'b0};

  always @(posedge clk) begin
    if (!rst_n) begin
      second_reg <= 1'b0;
    end else begin
      second_reg <= pick;
    end
  end

  always @(posedge clk) begin
    if (pick) begin
      second_buf_reg <= grant_idx;
    end
  end

  // --------------------------------------------------------------------------
  // RAM read and decode stages
  // --------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n) begin
      ram_valid_reg <= 1'b0;
      dec_valid_reg <= 1'b0;
    end else begin
      ram_valid_reg <= lb_rd_valid;
      dec_valid_reg <= ram_valid_reg;
    end
  end

  always @(posedge clk) begin
    ram_buf_reg <= lb_rd_row[LB_W:1];
    ram_beat_reg <= lb_rd_row[0];
    dec_hdr_reg <= {
      {{(IDX_W - LB_W) {1'b0}}, ram_buf_reg},
      ram_beat_reg,
      lb_src[ram_buf_reg*`CVH_CORE_W+:`CVH_CORE_W],
      lb_txn[ram_buf_reg*`CVH_TXN_W+:`CVH_TXN_W],
      lb_gstate[ram_buf_reg*`CVH_GSTATE_W+:`CVH_GSTATE_W]
    };
  end

  // --------------------------------------------------------------------------
  // Skid queue and output register
  // --------------------------------------------------------------------------
  reg  [BEAT_W-1:0] out_reg;
  wire [BEAT_W-1:0] arrive = {dec_hdr_reg, lb_rd_poison, lb_rd_data};
  wire [BEAT_W-1:0] skid_head;
  wire              skid_empty;
  wire              unused_skid_full;
  wire              out_free = !out_valid_reg || m_dat_ready;
  wire              skid_pop = !skid_empty && out_free;
  wire              skid_push = lb_rd_data_valid && !(skid_empty && out_free);

  cvh_fifo #(
      .WIDTH(BEAT_W),
      .DEPTH(SKID_DEPTH)
  ) u_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (skid_push),
      .push_data(arrive),
      .full     (unused_skid_full),
      .pop      (skid_pop),
      .pop_data (skid_head),
      .empty    (skid_empty),
      .count    (skid_count)
  );

  // --------------------------------------------------------------------------
  // AtomicData
  // --------------------------------------------------------------------------

  // The one-beat result enters the output register only when no CompData beat
  // is queued or on its way from the line buffer, so the skid accounting holds.
  reg               out_atomic_reg;
  wire [BEAT_W-1:0] at_beat = {
    {{(IDX_W - TRK_W) {1'b0}}, at_trk},
    1'b0,
    trk_src[at_trk*`CVH_CORE_W+:`CVH_CORE_W],
    trk_txn[at_trk*`CVH_TXN_W+:`CVH_TXN_W],
    `CVH_GSTATE_I,
    at_poison,
    at_data
  };
  wire              at_take = at_valid && at_ready;

  assign at_ready = out_free && skid_empty && !lb_rd_data_valid && !ram_valid_reg
                    && !dec_valid_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      out_atomic_reg <= 1'b0;
    end else if (out_free) begin
      out_atomic_reg <= at_take;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      out_valid_reg <= 1'b0;
    end else if (out_free) begin
      out_valid_reg <= skid_pop || lb_rd_data_valid || at_take;
    end
  end

  always @(posedge clk) begin
    if (skid_pop) begin
      out_reg <= skid_head;
    end else if (out_free && lb_rd_data_valid) begin
      out_reg <= arrive;
    end else if (at_take) begin
      out_reg <= at_beat;
    end
  end

  // --------------------------------------------------------------------------
  // Outputs
  // --------------------------------------------------------------------------
  wire [IDX_W-1:0] out_idx = out_reg[BEAT_W-1-:IDX_W];

  assign m_dat_valid = out_valid_reg;
  assign m_dat_opcode = out_atomic_reg ? `CVH_MDAT_ATOMIC : `CVH_MDAT_COMP_DATA;
  wire [`CVH_TRK_W-1:0] out_trk = {{(`CVH_TRK_W - TRK_W) {1'b0}}, out_idx[TRK_W-1:0]};
  wire [ `CVH_LB_W-1:0] out_buf = {{(`CVH_LB_W - LB_W) {1'b0}}, out_idx[LB_W-1:0]};

  assign m_dat_htid = out_atomic_reg ? {`CVH_HTID_TRK, out_trk} : {`CVH_HTID_LB, out_buf};
  assign m_dat_beat = out_reg[BEAT_W-1-IDX_W];
  assign {m_dat_tgt, m_dat_txn, m_dat_state, m_dat_poison, m_dat_data} =
      out_reg[BEAT_W-2-IDX_W:0];

  // --------------------------------------------------------------------------
  // Completion and busy mask
  // --------------------------------------------------------------------------
  reg                   sent_valid_reg;
  reg  [      LB_W-1:0] sent_buf_reg;

  wire [ LINE_BUFS-1:0] pick_mask = pick ? grant : {LINE_BUFS{1'b0}};
  wire [ LINE_BUFS-1:0] sent_mask = sent_valid_reg ? (LB_ONE << sent_buf_reg) : {LINE_BUFS{1'b0}};

  always @(posedge clk) begin
    if (!rst_n) begin
      sent_valid_reg <= 1'b0;
      busy_reg       <= {LINE_BUFS{1'b0}};
    end else begin
      sent_valid_reg <= out_valid_reg && m_dat_ready && m_dat_beat && !out_atomic_reg;
      busy_reg       <= (busy_reg | pick_mask) & ~sent_mask;
    end
  end

  always @(posedge clk) begin
    sent_buf_reg <= out_idx[LB_W-1:0];
  end

  assign data_sent_valid = sent_valid_reg;
  assign data_sent_buf   = sent_buf_reg;

  // AtomicData handshake, which ends the far atomic at its tracker
  reg             at_sent_valid_reg;
  reg [TRK_W-1:0] at_sent_trk_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      at_sent_valid_reg <= 1'b0;
    end else begin
      at_sent_valid_reg <= out_valid_reg && m_dat_ready && out_atomic_reg;
    end
  end

  always @(posedge clk) begin
    at_sent_trk_reg <= out_idx[TRK_W-1:0];
  end

  assign at_sent_valid = at_sent_valid_reg;
  assign at_sent_trk   = at_sent_trk_reg;

endmodule
