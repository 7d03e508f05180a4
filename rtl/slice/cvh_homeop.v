// ============================================================================
// cvh_homeop.v
// Far atomics and I/O line operations at the home
// ============================================================================
`include "cvh_defs.vh"

module cvh_homeop #(
    parameter TRACKERS = 64,
    parameter VICTIMS  = 64
) (
    input wire clk,
    input wire rst_n,

    // Entry lifetime and lookup result
    input wire                           alloc_valid,
    input wire [   $clog2(TRACKERS)-1:0] alloc_trk,
    input wire [      `CVH_REQ_OP_W-1:0] alloc_opcode,
    input wire                           res_valid,
    input wire [   $clog2(TRACKERS)-1:0] res_trk,
    input wire                           res_wait,
    input wire                           rd_done_valid,
    input wire [   $clog2(TRACKERS)-1:0] rd_done_trk,
    input wire [           TRACKERS-1:0] rsp_done,
    input wire [TRACKERS*`CVH_TXN_W-1:0] trk_txn,

    // Tracker flags
    output wire [TRACKERS-1:0] home,
    output wire [TRACKERS-1:0] hold,

    // Snoop data buffer
    output wire [      TRACKERS-1:0] snp_want,
    input  wire [      TRACKERS-1:0] snp_got,
    output wire                      snp_rd_valid,
    output wire [$clog2(TRACKERS):0] snp_rd_row,
    input  wire [   `CVH_DATA_W-1:0] snp_rd_data,
    input  wire                      snp_rd_poison,

    // Payload RAM
    output wire                                    pay_rd_valid,
    output wire [            $clog2(TRACKERS)-1:0] pay_rd_trk,
    input  wire [`CVH_LINE_STRB_W+`CVH_LINE_W-1:0] pay_rd_data,

    // Line buffer copy read
    output wire                      lb_hold,
    output wire                      lb_rd_valid,
    output wire [$clog2(TRACKERS):0] lb_rd_row,
    input  wire [   `CVH_DATA_W-1:0] lb_rd_data,
    input  wire                      lb_rd_poison,

    // Victim entry for the new line
    input  wire                        vic_free_valid,
    input  wire [ $clog2(VICTIMS)-1:0] vic_free_idx,
    output wire                        vic_claim,
    output wire                        vic_alloc_valid,
    output wire [$clog2(TRACKERS)-1:0] vic_alloc_trk,
    output wire                        vic_done_valid,
    output wire [ $clog2(VICTIMS)-1:0] vic_done_idx,

    // Victim data write, yielding to the WriteData intake for a bounded time
    input  wire                     vd_busy,
    output wire                     vd_hold,
    output wire                     vd_wr_valid,
    output wire [$clog2(VICTIMS):0] vd_wr_row,
    output wire [  `CVH_DATA_W-1:0] vd_wr_data,
    output wire                     vd_wr_poison,

    // AtomicData
    output wire                        at_valid,
    input  wire                        at_ready,
    output wire [$clog2(TRACKERS)-1:0] at_trk,
    output wire [     `CVH_DATA_W-1:0] at_data,
    output wire                        at_poison,
    input  wire                        at_sent_valid,
    input  wire [$clog2(TRACKERS)-1:0] at_sent_trk,

    // I/O completions
    output wire                     io_cpl_valid,
    input  wire                     io_cpl_ready,
    output wire [`CVH_IO_TAG_W-1:0] io_cpl_tag,
    output wire                     io_cpl_write,
    output wire                     io_cpl_beat,
    output wire [  `CVH_DATA_W-1:0] io_cpl_data,
    output wire                     io_cpl_poison
);

  localparam TRK_W = $clog2(TRACKERS);
  localparam VIC_W = $clog2(VICTIMS);
  localparam DATA_W = `CVH_DATA_W;
  localparam LINE_W = `CVH_LINE_W;
  localparam STRB_W = `CVH_LINE_STRB_W;
  localparam BEAT_STRB = STRB_W / 2;
  localparam [TRACKERS-1:0] ONE = {{(TRACKERS - 1) {1'b0}}, 1'b1};
  localparam WR_PATIENCE = 4;
  localparam WAIT_W = $clog2(WR_PATIENCE + 1);

  // Operation kinds
  localparam [1:0] K_ATOMIC = 2'd0;
  localparam [1:0] K_READ = 2'd1;
  localparam [1:0] K_WRITE = 2'd2;
  localparam [1:0] K_FULL = 2'd3;

  // Atomic operand fields in the payload row
  localparam P_OPERAND = 0;
  localparam P_COMPARE = 64;
  localparam P_SIZE = 128;
  localparam P_ATOP = 129;
  localparam P_OFFSET = P_ATOP + `CVH_ATOP_W;

  // Sequencer states
  localparam [3:0] S_IDLE = 4'd0;
  localparam [3:0] S_BLOCK = 4'd1;
  localparam [3:0] S_RD0 = 4'd2;
  localparam [3:0] S_RD1 = 4'd3;
  localparam [3:0] S_CAP0 = 4'd4;
  localparam [3:0] S_CAP1 = 4'd5;
  localparam [3:0] S_ALU = 4'd6;
  localparam [3:0] S_ALU_WAIT = 4'd7;
  localparam [3:0] S_ALU_DONE = 4'd8;
  localparam [3:0] S_MERGE = 4'd9;
  localparam [3:0] S_WR0 = 4'd10;
  localparam [3:0] S_WR1 = 4'd11;
  localparam [3:0] S_ATOMIC = 4'd12;
  localparam [3:0] S_CPL0 = 4'd13;
  localparam [3:0] S_CPL1 = 4'd14;
  localparam [3:0] S_CPL_WRITE = 4'd15;

  // ==========================================================================
  // Per-tracker state
  // ==========================================================================

  reg  [  TRACKERS-1:0] home_reg;
  reg  [TRACKERS*2-1:0] kind_reg;
  reg  [  TRACKERS-1:0] resolved_reg;
  reg  [  TRACKERS-1:0] mem_reg;
  reg  [  TRACKERS-1:0] started_reg;
  reg  [  TRACKERS-1:0] copied_reg;
  reg  [  TRACKERS-1:0] fin_reg;

  reg  [           1:0] alloc_kind;
  reg                   alloc_home;

  always @* begin
    alloc_home = 1'b1;
    case (alloc_opcode)
      `CVH_REQ_ATOMIC:        alloc_kind = K_ATOMIC;
      `CVH_REQ_IO_READ:       alloc_kind = K_READ;
      `CVH_REQ_IO_WRITE:      alloc_kind = K_WRITE;
      `CVH_REQ_IO_WRITE_FULL: alloc_kind = K_FULL;
      default: begin
        alloc_kind = K_ATOMIC;
        alloc_home = 1'b0;
      end
    endcase
  end

  // Work offered to the sequencer
  reg [TRACKERS-1:0] need_line;
  reg [TRACKERS-1:0] ready_copy;
  reg [TRACKERS-1:0] ready_read;
  reg [TRACKERS-1:0] ready_wcpl;

  always @* begin : b_ready
    integer t;
    reg [1:0] kind;
    reg       line_in;
    for (t = 0; t < TRACKERS; t = t + 1) begin
      kind          = kind_reg[t*2+:2];
      line_in       = snp_got[t] || mem_reg[t];
      need_line[t]  = (kind != K_FULL);
      ready_copy[t] = home_reg[t] && resolved_reg[t] && !started_reg[t] && (kind != K_READ)
                      && (line_in || !need_line[t]);
      ready_read[t] = home_reg[t] && resolved_reg[t] && !started_reg[t] && (kind == K_READ)
                      && line_in;
      ready_wcpl[t] = home_reg[t] && copied_reg[t] && !fin_reg[t] && rsp_done[t]
                      && (kind != K_ATOMIC);
    end
  end

  assign home     = home_reg;
  assign hold     = home_reg & ~fin_reg;
  assign snp_want = home_reg & need_line & ~started_reg & ~mem_reg;

  // ==========================================================================
  // Pick
  // ==========================================================================

  reg  [         3:0] state_reg;
  wire                idle = (state_reg == S_IDLE);
  wire [TRACKERS-1:0] pick_req = (ready_copy & {TRACKERS{vic_free_valid}}) | ready_read | ready_wcpl;
  wire                pick_valid;
  wire [TRACKERS-1:0] pick_grant;
  wire [   TRK_W-1:0] pick_idx;
  wire                pick = idle && pick_valid;

  cvh_rr_arb #(
      .N(TRACKERS)
  ) u_pick_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (pick_req),
      .advance    (pick),
      .grant_valid(pick_valid),
      .grant      (pick_grant),
      .grant_idx  (pick_idx)
  );

  wire [1:0] pick_kind = kind_reg[pick_idx*2+:2];
  wire       pick_wcpl = ready_wcpl[pick_idx];
  wire       pick_copy = !pick_wcpl && (pick_kind != K_READ);
  wire       pick_snp = snp_got[pick_idx];
  wire       pick_lb = !pick_snp && (pick_kind != K_FULL);

  // While a copy waits, the WriteDataGo offer is held back for it
  assign vic_claim       = idle && (|ready_copy);
  assign vic_alloc_valid = pick && pick_copy;
  assign vic_alloc_trk   = pick_idx;

  // ==========================================================================
  // Sequencer
  // ==========================================================================

  reg  [    TRK_W-1:0] op_trk_reg;
  reg  [          1:0] op_kind_reg;
  reg                  op_snp_reg;
  reg                  op_lb_reg;
  reg  [    VIC_W-1:0] op_vic_reg;
  reg  [   LINE_W-1:0] line_reg;
  reg  [          1:0] poison_reg;
  reg  [          2:0] word_reg;
  reg  [         63:0] old_reg;

  wire [   DATA_W-1:0] src_data = op_snp_reg ? snp_rd_data : lb_rd_data;
  wire                 src_poison = op_snp_reg ? snp_rd_poison : lb_rd_poison;

  // The payload row is read in S_CAP1 and used straight from the RAM in
  // S_ALU or S_MERGE, so only the operand's word is kept for later states.
  wire [         63:0] opd_operand = pay_rd_data[P_OPERAND+:64];
  wire [         63:0] opd_compare = pay_rd_data[P_COMPARE+:64];
  wire                 opd_size = pay_rd_data[P_SIZE];
  wire [`CVH_ATOP_W-1:0] opd_atop = pay_rd_data[P_ATOP+:`CVH_ATOP_W];
  wire [`CVH_LINE_OFS_W-1:0] opd_offset = pay_rd_data[P_OFFSET+:`CVH_LINE_OFS_W];
  wire [          2:0] opd_word = opd_offset[5:3];
  wire                 opd_beat = opd_offset[5];
  wire                 word_beat = word_reg[2];

  // ALU
  wire [         63:0] alu_out_word;
  wire [         63:0] alu_out_old;

  cvh_atomic u_alu (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (state_reg == S_ALU),
      .in_word   (line_reg[opd_word*64+:64]),
      .in_upper  (opd_offset[2]),
      .in_size   (opd_size),
      .in_atop   (opd_atop),
      .in_operand(opd_operand),
      .in_compare(opd_compare),
      .in_poison (poison_reg[opd_beat]),
      .out_word  (alu_out_word),
      .out_old   (alu_out_old)
  );

  // Write data merged under the strobes. A beat written whole loses its poison.
  reg [LINE_W-1:0] merged;
  reg [       1:0] merged_poison;

  always @* begin : b_merge
    integer i;
    for (i = 0; i < STRB_W; i = i + 1) begin
      merged[i*8+:8] = pay_rd_data[LINE_W+i] ? pay_rd_data[i*8+:8] : line_reg[i*8+:8];
    end
    for (i = 0; i < 2; i = i + 1) begin
      merged_poison[i] = poison_reg[i] && !(&pay_rd_data[LINE_W+i*BEAT_STRB+:BEAT_STRB]);
    end
  end

  wire writing = (state_reg == S_WR0) || (state_reg == S_WR1);
  wire wr_go = !vd_busy;
  wire at_go = at_ready;
  wire cpl_go = io_cpl_ready;

  // Victim write turn. Once the copy has lost WR_PATIENCE cycles to the
  // intake, s_dat credits are held back until both beats are written. The
  // crossbar can then send only the four messages it holds credits for, so
  // the intake runs dry and the copy waits at most 15 cycles in all.
  reg  [WAIT_W-1:0] wr_wait_reg;
  wire              wr_patience_out = (wr_wait_reg == WR_PATIENCE[WAIT_W-1:0]);

  always @(posedge clk) begin
    if (!rst_n || !writing) begin
      wr_wait_reg <= {WAIT_W{1'b0}};
    end else if (vd_busy && !wr_patience_out) begin
      wr_wait_reg <= wr_wait_reg + 1'b1;
    end
  end

  assign vd_hold = writing && wr_patience_out;

  reg  [3:0] state_next;

  always @* begin
    state_next = state_reg;
    case (state_reg)
      S_IDLE: begin
        if (pick) begin
          if (pick_wcpl) begin
            state_next = S_CPL_WRITE;
          end else if (pick_lb) begin
            state_next = S_BLOCK;
          end else begin
            state_next = S_RD0;
          end
        end
      end
      S_BLOCK:    state_next = S_RD0;
      S_RD0:      state_next = S_RD1;
      S_RD1:      state_next = S_CAP0;
      S_CAP0:     state_next = S_CAP1;
      S_CAP1: begin
        case (op_kind_reg)
          K_ATOMIC: state_next = S_ALU;
          K_READ:   state_next = S_CPL0;
          default:  state_next = S_MERGE;
        endcase
      end
      S_ALU:      state_next = S_ALU_WAIT;
      S_ALU_WAIT: state_next = S_ALU_DONE;
      S_ALU_DONE: state_next = S_WR0;
      S_MERGE:    state_next = S_WR0;
      S_WR0:      if (wr_go) state_next = S_WR1;
      S_WR1: begin
        if (wr_go) begin
          state_next = (op_kind_reg == K_ATOMIC) ? S_ATOMIC : S_IDLE;
        end
      end
      S_ATOMIC:   if (at_go) state_next = S_IDLE;
      S_CPL0:     if (cpl_go) state_next = S_CPL1;
      S_CPL1:     if (cpl_go) state_next = S_IDLE;
      default:    if (cpl_go) state_next = S_IDLE;
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= S_IDLE;
    end else begin
      state_reg <= state_next;
    end
  end

  // Operation registers
  always @(posedge clk) begin
    if (pick) begin
      op_trk_reg  <= pick_idx;
      op_kind_reg <= pick_kind;
      op_snp_reg  <= pick_snp;
      op_lb_reg   <= pick_lb;
      op_vic_reg  <= vic_free_idx;
    end
    if (state_reg == S_CAP0) begin
      line_reg[0+:DATA_W] <= src_data;
      poison_reg[0]       <= src_poison;
    end
    if (state_reg == S_CAP1) begin
      line_reg[DATA_W+:DATA_W] <= src_data;
      poison_reg[1]            <= src_poison;
    end
    if (state_reg == S_ALU) begin
      word_reg <= opd_word;
    end
    if (state_reg == S_ALU_DONE) begin
      line_reg[word_reg*64+:64] <= alu_out_word;
      old_reg                   <= alu_out_old;
    end
    if (state_reg == S_MERGE) begin
      line_reg   <= merged;
      poison_reg <= merged_poison;
    end
  end

  wire unused_alu = &{1'b0, opd_offset[1:0]};

  // ==========================================================================
  // Per-tracker updates
  // ==========================================================================

  wire [TRACKERS-1:0] alloc_mask = alloc_valid ? (ONE << alloc_trk) : {TRACKERS{1'b0}};
  wire [TRACKERS-1:0] res_mask = (res_valid && !res_wait) ? (ONE << res_trk) : {TRACKERS{1'b0}};
  wire [TRACKERS-1:0] mem_mask = rd_done_valid ? (ONE << rd_done_trk) : {TRACKERS{1'b0}};
  wire [TRACKERS-1:0] op_mask = ONE << op_trk_reg;
  wire [TRACKERS-1:0] start_mask = (pick && !pick_wcpl) ? pick_grant : {TRACKERS{1'b0}};
  wire                copy_end = (state_reg == S_WR1) && wr_go;
  wire                op_end = ((state_reg == S_CPL1) && cpl_go)
                               || ((state_reg == S_CPL_WRITE) && cpl_go);
  wire [TRACKERS-1:0] copied_mask = (copy_end && (op_kind_reg != K_ATOMIC)) ? op_mask
                                                                            : {TRACKERS{1'b0}};

  // An atomic ends at the m_dat handshake of its AtomicData, not when
  // cvh_dsend takes the beat, because a later request to the line must not be
  // looked up while the beat still waits there. The sequencer moves on meanwhile.
  wire [TRACKERS-1:0] at_sent_mask = at_sent_valid ? (ONE << at_sent_trk) : {TRACKERS{1'b0}};
  wire [TRACKERS-1:0] fin_mask = (op_end ? op_mask : {TRACKERS{1'b0}}) | at_sent_mask;

  always @(posedge clk) begin : b_state
    integer t;
    if (!rst_n) begin
      home_reg     <= {TRACKERS{1'b0}};
      resolved_reg <= {TRACKERS{1'b0}};
      mem_reg      <= {TRACKERS{1'b0}};
      started_reg  <= {TRACKERS{1'b0}};
      copied_reg   <= {TRACKERS{1'b0}};
      fin_reg      <= {TRACKERS{1'b0}};
    end else begin
      for (t = 0; t < TRACKERS; t = t + 1) begin
        if (alloc_mask[t]) begin
          home_reg[t] <= alloc_home;
        end
      end
      resolved_reg <= (resolved_reg | res_mask) & ~alloc_mask;
      mem_reg      <= (mem_reg | (mem_mask & home_reg)) & ~alloc_mask;
      started_reg  <= (started_reg | start_mask) & ~alloc_mask;
      copied_reg   <= (copied_reg | copied_mask) & ~alloc_mask;
      fin_reg      <= (fin_reg | fin_mask) & ~alloc_mask;
    end
  end

  always @(posedge clk) begin : b_kind
    integer t;
    for (t = 0; t < TRACKERS; t = t + 1) begin
      if (alloc_mask[t]) begin
        kind_reg[t*2+:2] <= alloc_kind;
      end
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================

  wire reading = (state_reg == S_RD0) || (state_reg == S_RD1);
  wire [TRK_W:0] src_row = {op_trk_reg, (state_reg == S_RD1)};

  assign lb_hold      = op_lb_reg && ((state_reg == S_BLOCK) || reading);
  assign lb_rd_valid  = op_lb_reg && reading;
  assign lb_rd_row    = src_row;
  assign snp_rd_valid = op_snp_reg && reading;
  assign snp_rd_row   = src_row;
  assign pay_rd_valid = (state_reg == S_CAP1);
  assign pay_rd_trk   = op_trk_reg;

  wire   wr_beat = (state_reg == S_WR1);

  assign vd_wr_valid    = writing && wr_go;
  assign vd_wr_row      = {op_vic_reg, wr_beat};
  assign vd_wr_data     = wr_beat ? line_reg[DATA_W+:DATA_W] : line_reg[0+:DATA_W];
  assign vd_wr_poison   = poison_reg[wr_beat];
  assign vic_done_valid = copy_end;
  assign vic_done_idx   = op_vic_reg;

  // Bits 63:0 carry the old value and the rest are zero
  assign at_valid  = (state_reg == S_ATOMIC);
  assign at_trk    = op_trk_reg;
  assign at_data   = {{(DATA_W - 64) {1'b0}}, old_reg};
  assign at_poison = poison_reg[word_beat];

  wire cpl_beat = (state_reg == S_CPL1);

  assign io_cpl_valid  = (state_reg == S_CPL0) || (state_reg == S_CPL1)
                         || (state_reg == S_CPL_WRITE);
  assign io_cpl_tag    = trk_txn[op_trk_reg*`CVH_TXN_W+:`CVH_IO_TAG_W];
  assign io_cpl_write  = (state_reg == S_CPL_WRITE);
  assign io_cpl_beat   = cpl_beat;
  assign io_cpl_data   = io_cpl_write ? {DATA_W{1'b0}}
                         : cpl_beat ? line_reg[DATA_W+:DATA_W] : line_reg[0+:DATA_W];
  assign io_cpl_poison = !io_cpl_write && poison_reg[cpl_beat];

endmodule
