// ============================================================================
// cvh_owner_chk.sv
// Line ownership, Grant hazard and exclusive grant assertions
// ============================================================================
`include "cvh_defs.vh"

module cvh_owner_chk #(
    parameter SF_SETS   = 8192,
    parameter TRACKERS  = 64,
    parameter VICTIMS   = 64,
    parameter LINE_BUFS = 64,
    parameter ACKS      = 16
) (
    input logic clk,
    input logic rst_n,

    // Tracker entries
    input logic [          TRACKERS-1:0] trk_live,
    input logic [          TRACKERS-1:0] trk_chain,
    input logic [          TRACKERS-1:0] trk_wack,
    input logic [          TRACKERS-1:0] trk_wlb,
    input logic [          TRACKERS-1:0] trk_wvic,
    input logic [          TRACKERS-1:0] trk_resolved,
    input logic [TRACKERS*`CVH_LA_W-1:0] trk_la,

    // CompAck table, detached line buffers, recalls and set recovery
    input logic [              ACKS-1:0] ack_valid,
    input logic [    ACKS*`CVH_LA_W-1:0] ack_la,
    input logic [         LINE_BUFS-1:0] lb_det,
    input logic [LINE_BUFS*`CVH_LA_W-1:0] lb_la,
    input logic [           VICTIMS-1:0] vic_recalling,
    input logic [ VICTIMS*`CVH_LA_W-1:0] vic_la,
    input logic [                   2:0] rcv_state,
    input logic [   $clog2(SF_SETS)-1:0] rcv_set,

    // Snoop filter write of a lookup pass
    input logic                                        sf_lookup,
    input logic                                        sf_write_new,
    input logic [                   `CVH_REQ_OP_W-1:0] sf_op,
    input logic [                     `CVH_CORE_W-1:0] sf_src,
    input logic [             `CVH_STATE_W-1:0] sf_new_state,
    input logic [               `CVH_CORES-1:0] sf_new_presence,

    // Messages accepted from trackers
    input logic                        msg_sent_valid,
    input logic [$clog2(TRACKERS)-1:0] msg_sent_trk,
    input logic                        fg_sent_valid,
    input logic [$clog2(TRACKERS)-1:0] fg_sent_trk,

    // Ports
    input logic                                    m_snp_valid,
    input logic                                    m_snp_ready,
    input logic [               `CVH_SNP_OP_W-1:0] m_snp_opcode,
    input logic [                   `CVH_LA_W-1:0] m_snp_la,
    input logic [                  `CVH_CORES-1:0] m_snp_targets,
    input logic [                  `CVH_HTID_W-1:0] m_snp_htid,
    input logic                                    m_rsp_valid,
    input logic                                    m_rsp_ready,
    input logic [              `CVH_MRSP_OP_W-1:0] m_rsp_opcode,
    input logic [                 `CVH_CORE_W-1:0] m_rsp_tgt,
    input logic [                  `CVH_TXN_W-1:0] m_rsp_txn,
    input logic                                    m_dat_valid,
    input logic                                    m_dat_ready,
    input logic [              `CVH_MDAT_OP_W-1:0] m_dat_opcode,
    input logic [                 `CVH_CORE_W-1:0] m_dat_tgt,
    input logic [                  `CVH_TXN_W-1:0] m_dat_txn,
    input logic [                 `CVH_HTID_W-1:0] m_dat_htid,
    input logic [               `CVH_GSTATE_W-1:0] m_dat_state,
    input logic                                    m_dat_beat,
    input logic                                    s_rsp_valid,
    input logic                                    s_rsp_ready,
    input logic [              `CVH_RSP_SLOTS-1:0] s_rsp_slot_valid,
    input logic [`CVH_RSP_SLOTS*`CVH_RSP_OP_W-1:0] s_rsp_opcode,
    input logic [  `CVH_RSP_SLOTS*`CVH_HTID_W-1:0] s_rsp_htid,
    input logic [  `CVH_RSP_SLOTS*`CVH_CORE_W-1:0] s_rsp_src,
    input logic                                    s_dat_valid,
    input logic                                    s_dat_ready,
    input logic [              `CVH_SDAT_OP_W-1:0] s_dat_opcode,
    input logic [                 `CVH_HTID_W-1:0] s_dat_htid,
    input logic [                 `CVH_CORE_W-1:0] s_dat_src,
    input logic                                    s_dat_beat
);

  localparam LA_W = `CVH_LA_W;
  localparam SET_W = $clog2(SF_SETS);
  localparam SET_LSB = 3;
  localparam TRK_W = $clog2(TRACKERS);
  localparam CORES = `CVH_CORES;
  localparam SLOTS = `CVH_RSP_SLOTS;
  localparam GRANTS = TRACKERS + LINE_BUFS;
  localparam SNOOPS = TRACKERS + VICTIMS;
  localparam [2:0] RCV_IDLE = 3'd0;
  localparam [2:0] RCV_DRAIN = 3'd1;

  // ==========================================================================
  // Line owners
  // ==========================================================================

  // A tracker owns its line once no hazard wait is left. Against a recall
  // or a set in recovery only a looked-up tracker counts, because an entry
  // that has not reached its lookup finds the recall there and waits.
  wire [TRACKERS-1:0] trk_head = trk_live & ~trk_chain & ~trk_wack & ~trk_wlb & ~trk_wvic;
  wire [TRACKERS-1:0] trk_done = trk_head & trk_resolved;
  wire                rcv_owns = rcv_state != RCV_IDLE && rcv_state != RCV_DRAIN;

  function automatic logic [SET_W-1:0] set_of(input logic [LA_W-1:0] la);
    /* verilator lint_off UNUSEDSIGNAL */
    logic [LA_W-1:0] line = la;
    /* verilator lint_on UNUSEDSIGNAL */
    return line[SET_LSB+:SET_W];
  endfunction

  // The compares run once per clock edge into flags checked one cycle later,
  // which keeps them out of the combinational evaluation of the top-level
  // model
  logic [7:0] clash_reg;

  // The proofs compare every pair, which adds no state to their model
`ifdef FORMAL
  always_ff @(posedge clk) begin
    logic clash_trk_trk;
    logic clash_trk_ack;
    logic clash_trk_lb;
    logic clash_ack_lb;
    logic clash_ack_ack;
    logic clash_lb_lb;
    logic clash_recall;
    logic clash_recover;
    clash_trk_trk = 1'b0;
    clash_trk_ack = 1'b0;
    clash_trk_lb  = 1'b0;
    clash_ack_lb  = 1'b0;
    clash_ack_ack = 1'b0;
    clash_lb_lb   = 1'b0;
    clash_recall  = 1'b0;
    clash_recover = 1'b0;

    // Trackers against each other, the table and the buffers
    for (int a = 0; a < TRACKERS; a++) begin
      for (int b = a + 1; b < TRACKERS; b++) begin
        if (trk_head[a] && trk_head[b] && trk_la[a*LA_W+:LA_W] == trk_la[b*LA_W+:LA_W]) begin
          clash_trk_trk = 1'b1;
        end
      end
      for (int k = 0; k < ACKS; k++) begin
        if (trk_head[a] && ack_valid[k] && trk_la[a*LA_W+:LA_W] == ack_la[k*LA_W+:LA_W]) begin
          clash_trk_ack = 1'b1;
        end
      end
      for (int b = 0; b < LINE_BUFS; b++) begin
        if (trk_head[a] && lb_det[b] && trk_la[a*LA_W+:LA_W] == lb_la[b*LA_W+:LA_W]) begin
          clash_trk_lb = 1'b1;
        end
      end
    end

    // Table entries and buffers
    for (int k = 0; k < ACKS; k++) begin
      for (int j = k + 1; j < ACKS; j++) begin
        if (ack_valid[k] && ack_valid[j] && ack_la[k*LA_W+:LA_W] == ack_la[j*LA_W+:LA_W]) begin
          clash_ack_ack = 1'b1;
        end
      end
      for (int b = 0; b < LINE_BUFS; b++) begin
        if (ack_valid[k] && lb_det[b] && ack_la[k*LA_W+:LA_W] == lb_la[b*LA_W+:LA_W]) begin
          clash_ack_lb = 1'b1;
        end
      end
    end
    for (int b = 0; b < LINE_BUFS; b++) begin
      for (int c = b + 1; c < LINE_BUFS; c++) begin
        if (lb_det[b] && lb_det[c] && lb_la[b*LA_W+:LA_W] == lb_la[c*LA_W+:LA_W]) begin
          clash_lb_lb = 1'b1;
        end
      end
    end

    // Recalls
    for (int v = 0; v < VICTIMS; v++) begin
      if (vic_recalling[v]) begin
        for (int w = v + 1; w < VICTIMS; w++) begin
          if (vic_recalling[w] && vic_la[v*LA_W+:LA_W] == vic_la[w*LA_W+:LA_W]) begin
            clash_recall = 1'b1;
          end
        end
        for (int a = 0; a < TRACKERS; a++) begin
          if (trk_done[a] && trk_la[a*LA_W+:LA_W] == vic_la[v*LA_W+:LA_W]) clash_recall = 1'b1;
        end
        for (int k = 0; k < ACKS; k++) begin
          if (ack_valid[k] && ack_la[k*LA_W+:LA_W] == vic_la[v*LA_W+:LA_W]) clash_recall = 1'b1;
        end
        for (int b = 0; b < LINE_BUFS; b++) begin
          if (lb_det[b] && lb_la[b*LA_W+:LA_W] == vic_la[v*LA_W+:LA_W]) clash_recall = 1'b1;
        end
      end
    end

    // A set past its drain belongs to the recovery alone
    if (rcv_owns) begin
      for (int a = 0; a < TRACKERS; a++) begin
        if (trk_done[a] && set_of(trk_la[a*LA_W+:LA_W]) == rcv_set) clash_recover = 1'b1;
      end
      for (int k = 0; k < ACKS; k++) begin
        if (ack_valid[k] && set_of(ack_la[k*LA_W+:LA_W]) == rcv_set) clash_recover = 1'b1;
      end
      for (int b = 0; b < LINE_BUFS; b++) begin
        if (lb_det[b] && set_of(lb_la[b*LA_W+:LA_W]) == rcv_set) clash_recover = 1'b1;
      end
      for (int v = 0; v < VICTIMS; v++) begin
        if (vic_recalling[v] && set_of(vic_la[v*LA_W+:LA_W]) == rcv_set) clash_recover = 1'b1;
      end
    end
    clash_reg <= rst_n ? {clash_trk_trk, clash_trk_ack, clash_trk_lb, clash_ack_ack, clash_ack_lb,
                          clash_lb_lb, clash_recall, clash_recover} : 8'd0;
  end
`else
  // Simulation compares only the entries that joined an owner set or changed
  // line since the last edge against every other entry. A pair in which
  // neither entry changed held the same lines one edge earlier, when no pair
  // clashed, so it cannot clash now. After reset and after any clash every
  // pair is compared again, which keeps each flag exactly that of the
  // all-pairs form above.
  logic                 full_reg;
  logic [ TRACKERS-1:0] prev_head_reg;
  logic [ TRACKERS-1:0] prev_done_reg;
  logic [     ACKS-1:0] prev_ack_reg;
  logic [LINE_BUFS-1:0] prev_lb_reg;
  logic [  VICTIMS-1:0] prev_vic_reg;
  logic [     LA_W-1:0] prev_trk_line_reg [ TRACKERS];
  logic [     LA_W-1:0] prev_ack_line_reg [     ACKS];
  logic [     LA_W-1:0] prev_lb_line_reg  [LINE_BUFS];
  logic [     LA_W-1:0] prev_vic_line_reg [  VICTIMS];

  always_ff @(posedge clk) begin
    logic [LA_W-1:0] trk_line[TRACKERS];
    logic [LA_W-1:0] ack_line[ACKS];
    logic [LA_W-1:0] lb_line[LINE_BUFS];
    logic [LA_W-1:0] vic_line[VICTIMS];
    logic [TRACKERS-1:0] head_new;
    logic [TRACKERS-1:0] done_new;
    logic [ACKS-1:0] ack_new;
    logic [LINE_BUFS-1:0] lb_new;
    logic [VICTIMS-1:0] vic_new;
    logic clash_trk_trk;
    logic clash_trk_ack;
    logic clash_trk_lb;
    logic clash_ack_lb;
    logic clash_ack_ack;
    logic clash_lb_lb;
    logic clash_recall;
    logic clash_recover;
    clash_trk_trk = 1'b0;
    clash_trk_ack = 1'b0;
    clash_trk_lb  = 1'b0;
    clash_ack_lb  = 1'b0;
    clash_ack_ack = 1'b0;
    clash_lb_lb   = 1'b0;
    clash_recall  = 1'b0;
    clash_recover = 1'b0;

    // Lines and new members
    for (int a = 0; a < TRACKERS; a++) begin
      trk_line[a] = trk_la[a*LA_W+:LA_W];
      head_new[a] = trk_head[a] && (full_reg || !prev_head_reg[a] || trk_line[a] != prev_trk_line_reg[a]);
      done_new[a] = trk_done[a] && (full_reg || !prev_done_reg[a] || trk_line[a] != prev_trk_line_reg[a]);
    end
    for (int k = 0; k < ACKS; k++) begin
      ack_line[k] = ack_la[k*LA_W+:LA_W];
      ack_new[k]  = ack_valid[k] && (full_reg || !prev_ack_reg[k] || ack_line[k] != prev_ack_line_reg[k]);
    end
    for (int b = 0; b < LINE_BUFS; b++) begin
      lb_line[b] = lb_la[b*LA_W+:LA_W];
      lb_new[b]  = lb_det[b] && (full_reg || !prev_lb_reg[b] || lb_line[b] != prev_lb_line_reg[b]);
    end
    for (int v = 0; v < VICTIMS; v++) begin
      vic_line[v] = vic_la[v*LA_W+:LA_W];
      vic_new[v]  = vic_recalling[v] && (full_reg || !prev_vic_reg[v] || vic_line[v] != prev_vic_line_reg[v]);
    end

    // New trackers
    for (int a = 0; a < TRACKERS; a++) begin
      if (head_new[a]) begin
        for (int b = 0; b < TRACKERS; b++) begin
          if (b != a && trk_head[b] && trk_line[b] == trk_line[a]) clash_trk_trk = 1'b1;
        end
        for (int k = 0; k < ACKS; k++) begin
          if (ack_valid[k] && ack_line[k] == trk_line[a]) clash_trk_ack = 1'b1;
        end
        for (int b = 0; b < LINE_BUFS; b++) begin
          if (lb_det[b] && lb_line[b] == trk_line[a]) clash_trk_lb = 1'b1;
        end
      end
      if (done_new[a]) begin
        for (int v = 0; v < VICTIMS; v++) begin
          if (vic_recalling[v] && vic_line[v] == trk_line[a]) clash_recall = 1'b1;
        end
      end
    end

    // New table entries
    for (int k = 0; k < ACKS; k++) begin
      if (ack_new[k]) begin
        for (int a = 0; a < TRACKERS; a++) begin
          if (trk_head[a] && trk_line[a] == ack_line[k]) clash_trk_ack = 1'b1;
        end
        for (int j = 0; j < ACKS; j++) begin
          if (j != k && ack_valid[j] && ack_line[j] == ack_line[k]) clash_ack_ack = 1'b1;
        end
        for (int b = 0; b < LINE_BUFS; b++) begin
          if (lb_det[b] && lb_line[b] == ack_line[k]) clash_ack_lb = 1'b1;
        end
        for (int v = 0; v < VICTIMS; v++) begin
          if (vic_recalling[v] && vic_line[v] == ack_line[k]) clash_recall = 1'b1;
        end
      end
    end

    // New buffers
    for (int b = 0; b < LINE_BUFS; b++) begin
      if (lb_new[b]) begin
        for (int a = 0; a < TRACKERS; a++) begin
          if (trk_head[a] && trk_line[a] == lb_line[b]) clash_trk_lb = 1'b1;
        end
        for (int k = 0; k < ACKS; k++) begin
          if (ack_valid[k] && ack_line[k] == lb_line[b]) clash_ack_lb = 1'b1;
        end
        for (int c = 0; c < LINE_BUFS; c++) begin
          if (c != b && lb_det[c] && lb_line[c] == lb_line[b]) clash_lb_lb = 1'b1;
        end
        for (int v = 0; v < VICTIMS; v++) begin
          if (vic_recalling[v] && vic_line[v] == lb_line[b]) clash_recall = 1'b1;
        end
      end
    end

    // New recalls
    for (int v = 0; v < VICTIMS; v++) begin
      if (vic_new[v]) begin
        for (int w = 0; w < VICTIMS; w++) begin
          if (w != v && vic_recalling[w] && vic_line[w] == vic_line[v]) clash_recall = 1'b1;
        end
        for (int a = 0; a < TRACKERS; a++) begin
          if (trk_done[a] && trk_line[a] == vic_line[v]) clash_recall = 1'b1;
        end
        for (int k = 0; k < ACKS; k++) begin
          if (ack_valid[k] && ack_line[k] == vic_line[v]) clash_recall = 1'b1;
        end
        for (int b = 0; b < LINE_BUFS; b++) begin
          if (lb_det[b] && lb_line[b] == vic_line[v]) clash_recall = 1'b1;
        end
      end
    end

    // A set past its drain belongs to the recovery alone
    if (rcv_owns) begin
      for (int a = 0; a < TRACKERS; a++) begin
        if (trk_done[a] && set_of(trk_line[a]) == rcv_set) clash_recover = 1'b1;
      end
      for (int k = 0; k < ACKS; k++) begin
        if (ack_valid[k] && set_of(ack_line[k]) == rcv_set) clash_recover = 1'b1;
      end
      for (int b = 0; b < LINE_BUFS; b++) begin
        if (lb_det[b] && set_of(lb_line[b]) == rcv_set) clash_recover = 1'b1;
      end
      for (int v = 0; v < VICTIMS; v++) begin
        if (vic_recalling[v] && set_of(vic_line[v]) == rcv_set) clash_recover = 1'b1;
      end
    end

    // Sets of this edge
    prev_head_reg <= trk_head;
    prev_done_reg <= trk_done;
    prev_ack_reg  <= ack_valid;
    prev_lb_reg   <= lb_det;
    prev_vic_reg  <= vic_recalling;
    for (int a = 0; a < TRACKERS; a++) prev_trk_line_reg[a] <= trk_line[a];
    for (int k = 0; k < ACKS; k++) prev_ack_line_reg[k] <= ack_line[k];
    for (int b = 0; b < LINE_BUFS; b++) prev_lb_line_reg[b] <= lb_line[b];
    for (int v = 0; v < VICTIMS; v++) prev_vic_line_reg[v] <= vic_line[v];

    if (!rst_n) begin
      clash_reg <= 8'd0;
      full_reg  <= 1'b1;
    end else begin
      clash_reg <= {clash_trk_trk, clash_trk_ack, clash_trk_lb, clash_ack_ack, clash_ack_lb,
                    clash_lb_lb, clash_recall, clash_recover};
      full_reg  <= clash_trk_trk || clash_trk_ack || clash_trk_lb || clash_ack_ack || clash_ack_lb
                   || clash_lb_lb || clash_recall || clash_recover;
    end
  end
`endif

  wire owner_clash = clash_reg != 8'd0;

  // ==========================================================================
  // Lines of the messages
  // ==========================================================================

  wire             rsp_take = m_rsp_valid && m_rsp_ready;
  wire             dat_take = m_dat_valid && m_dat_ready;
  wire             snp_take = m_snp_valid && m_snp_ready;
  wire             trk_msg = msg_sent_valid || fg_sent_valid;
  wire [TRK_W-1:0] msg_trk = fg_sent_valid ? fg_sent_trk : msg_sent_trk;
  wire [ LA_W-1:0] msg_la = trk_la[msg_trk*LA_W+:LA_W];
  wire [ LA_W-1:0] snp_la = m_snp_la;
  wire             snp_set_wide = m_snp_opcode == `CVH_SNP_INV_SET;

  // CompData names a line buffer or a tracker
  logic [LA_W-1:0] dat_la;
  logic            dat_known;
  always_comb begin
    dat_la    = '0;
    dat_known = 1'b0;
    if (m_dat_htid[`CVH_HTID_KIND] == `CVH_HTID_LB && int'(m_dat_htid[5:0]) < LINE_BUFS) begin
      dat_la    = lb_la[m_dat_htid[5:0]*LA_W+:LA_W];
      dat_known = 1'b1;
    end else if (m_dat_htid[`CVH_HTID_KIND] == `CVH_HTID_TRK && int'(m_dat_htid[5:0]) < TRACKERS) begin
      dat_la    = trk_la[m_dat_htid[5:0]*LA_W+:LA_W];
      dat_known = 1'b1;
    end
  end

  wire rsp_exclusive = m_rsp_opcode == `CVH_MRSP_GRANT || m_rsp_opcode == `CVH_MRSP_COMP_UPG;
  wire dat_exclusive = m_dat_opcode == `CVH_MDAT_COMP_DATA
                       && (m_dat_state == `CVH_GSTATE_E || m_dat_state == `CVH_GSTATE_M);

  // ==========================================================================
  // Grants waiting for their CompAck
  // ==========================================================================

  // A slot opens when a Grant is accepted, takes the htid of the CompData
  // that follows it and closes on the CompAck quoting that htid
  logic [     GRANTS-1:0] gr_valid_reg;
  logic [     GRANTS-1:0] gr_data_reg;
  logic [GRANTS*LA_W-1:0] gr_la_reg;
  logic [GRANTS*`CVH_CORE_W-1:0] gr_tgt_reg;
  logic [GRANTS*`CVH_TXN_W-1:0] gr_txn_reg;
  logic [GRANTS*`CVH_HTID_W-1:0] gr_htid_reg;
  logic                   gr_overflow_reg;

  logic [GRANTS-1:0] gr_ack;
  logic [GRANTS-1:0] gr_same;
  logic              gr_free_any;
  int                gr_free_idx;

  always_comb begin
    gr_ack      = '0;
    gr_same     = '0;
    gr_free_any = 1'b0;
    gr_free_idx = 0;
    for (int g = GRANTS - 1; g >= 0; g--) begin
      if (!gr_valid_reg[g]) begin
        gr_free_any = 1'b1;
        gr_free_idx = g;
      end
      // Read only under a data transfer
      if (dat_take) begin
        gr_same[g] = gr_valid_reg[g] && gr_tgt_reg[g*`CVH_CORE_W+:`CVH_CORE_W] == m_dat_tgt
                     && gr_txn_reg[g*`CVH_TXN_W+:`CVH_TXN_W] == m_dat_txn;
      end
      for (int j = 0; j < SLOTS; j++) begin
        if (s_rsp_valid && s_rsp_ready && s_rsp_slot_valid[j]
            && s_rsp_opcode[j*`CVH_RSP_OP_W+:`CVH_RSP_OP_W] == `CVH_RSP_COMP_ACK
            && gr_valid_reg[g] && gr_data_reg[g]
            && s_rsp_htid[j*`CVH_HTID_W+:`CVH_HTID_W] == gr_htid_reg[g*`CVH_HTID_W+:`CVH_HTID_W]
            && s_rsp_src[j*`CVH_CORE_W+:`CVH_CORE_W] == gr_tgt_reg[g*`CVH_CORE_W+:`CVH_CORE_W]) begin
          gr_ack[g] = 1'b1;
        end
      end
    end
  end

  wire gr_open = fg_sent_valid || (msg_sent_valid && m_rsp_opcode == `CVH_MRSP_GRANT);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      gr_valid_reg    <= '0;
      gr_data_reg     <= '0;
      gr_overflow_reg <= 1'b0;
    end else begin
      for (int g = 0; g < GRANTS; g++) begin
        if (gr_ack[g]) begin
          gr_valid_reg[g] <= 1'b0;
          gr_data_reg[g]  <= 1'b0;
        end else if (dat_take && m_dat_beat && m_dat_opcode == `CVH_MDAT_COMP_DATA && gr_same[g]) begin
          gr_data_reg[g]                               <= 1'b1;
          gr_htid_reg[g*`CVH_HTID_W+:`CVH_HTID_W]      <= m_dat_htid;
        end
      end
      if (gr_open) begin
        if (gr_free_any) begin
          gr_valid_reg[gr_free_idx]                          <= 1'b1;
          gr_data_reg[gr_free_idx]                           <= 1'b0;
          gr_la_reg[gr_free_idx*LA_W+:LA_W]                  <= msg_la;
          gr_tgt_reg[gr_free_idx*`CVH_CORE_W+:`CVH_CORE_W]   <= m_rsp_tgt;
          gr_txn_reg[gr_free_idx*`CVH_TXN_W+:`CVH_TXN_W]     <= m_rsp_txn;
        end else begin
          gr_overflow_reg <= 1'b1;
        end
      end
    end
  end

  // Messages of other transactions on a line under a Grant
  logic grant_snooped;
  logic grant_msg_other;
  logic grant_dat_other;

  always_comb begin
    grant_snooped   = 1'b0;
    grant_msg_other = 1'b0;
    grant_dat_other = 1'b0;
    for (int g = 0; g < GRANTS; g++) begin
      if (gr_valid_reg[g] && (m_snp_valid || (rsp_take && trk_msg) || (dat_take && dat_known))) begin
        if (m_snp_valid && (snp_set_wide ? set_of(gr_la_reg[g*LA_W+:LA_W]) == set_of(snp_la)
                                         : gr_la_reg[g*LA_W+:LA_W] == snp_la)) begin
          grant_snooped = 1'b1;
        end
        if (rsp_take && trk_msg && msg_la == gr_la_reg[g*LA_W+:LA_W]
            && {m_rsp_tgt, m_rsp_txn} != {gr_tgt_reg[g*`CVH_CORE_W+:`CVH_CORE_W],
                                          gr_txn_reg[g*`CVH_TXN_W+:`CVH_TXN_W]}) begin
          grant_msg_other = 1'b1;
        end
        if (dat_take && dat_known && dat_la == gr_la_reg[g*LA_W+:LA_W] && !gr_same[g]) begin
          grant_dat_other = 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // Invalidating snoops waiting for their responses
  // ==========================================================================

  // One slot per htid that can carry a snoop, holding the cores yet to answer
  function automatic int snoop_slot(input logic [`CVH_HTID_W-1:0] htid);
    if (htid[`CVH_HTID_KIND] == `CVH_HTID_TRK && int'(htid[5:0]) < TRACKERS) return int'(htid[5:0]);
    if (htid[`CVH_HTID_KIND] == `CVH_HTID_VIC && int'(htid[5:0]) < VICTIMS) begin
      return TRACKERS + int'(htid[5:0]);
    end
    return -1;
  endfunction

  function automatic logic snp_invalidates(input logic [`CVH_SNP_OP_W-1:0] op);
    return op == `CVH_SNP_UNIQUE_FWD || op == `CVH_SNP_INVALIDATE || op == `CVH_SNP_UNIQUE
           || op == `CVH_SNP_RECALL || op == `CVH_SNP_INV_SET;
  endfunction

  logic [SNOOPS*CORES-1:0] inv_wait_reg;
  logic [  SNOOPS*LA_W-1:0] inv_la_reg;
  logic [       SNOOPS-1:0] inv_set_reg;

  logic [SNOOPS*CORES-1:0] inv_answered;
  always_comb begin
    int s;
    inv_answered = '0;
    for (int j = 0; j < SLOTS; j++) begin
      s = snoop_slot(s_rsp_htid[j*`CVH_HTID_W+:`CVH_HTID_W]);
      if (s_rsp_valid && s_rsp_ready && s_rsp_slot_valid[j] && s >= 0
          && s_rsp_opcode[j*`CVH_RSP_OP_W+:`CVH_RSP_OP_W] != `CVH_RSP_COMP_ACK) begin
        inv_answered[s*CORES+int'(s_rsp_src[j*`CVH_CORE_W+:`CVH_CORE_W])] = 1'b1;
      end
    end
    // A SnpRespData to SnpInvalidateSet carries one dirty line, and its
    // SnpResp follows, so only that closes the wait
    s = snoop_slot(s_dat_htid);
    if (s_dat_valid && s_dat_ready && !s_dat_beat && s_dat_opcode == `CVH_SDAT_SNP_DATA && s >= 0
        && !inv_set_reg[s]) begin
      inv_answered[s*CORES+int'(s_dat_src)] = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    int s;
    if (!rst_n) begin
      inv_wait_reg <= '0;
    end else begin
      inv_wait_reg <= inv_wait_reg & ~inv_answered;
      s = snoop_slot(m_snp_htid);
      if (snp_take && s >= 0) begin
        inv_wait_reg[s*CORES+:CORES] <= snp_invalidates(m_snp_opcode) ? m_snp_targets : '0;
        inv_la_reg[s*LA_W+:LA_W]     <= snp_la;
        inv_set_reg[s]               <= snp_set_wide;
      end
    end
  end

  // Exclusive grant while another core still has to answer an invalidation
  logic [LA_W-1:0] excl_la;
  logic [ `CVH_CORE_W-1:0] excl_tgt;
  logic            excl_valid;
  logic            excl_early;

  always_comb begin
    excl_valid = 1'b0;
    excl_la    = msg_la;
    excl_tgt   = m_rsp_tgt;
    if (rsp_take && trk_msg && rsp_exclusive) begin
      excl_valid = 1'b1;
    end else if (dat_take && !m_dat_beat && dat_exclusive && dat_known) begin
      excl_valid = 1'b1;
      excl_la    = dat_la;
      excl_tgt   = m_dat_tgt;
    end
    excl_early = 1'b0;
    if (excl_valid) begin
      for (int s = 0; s < SNOOPS; s++) begin
        if ((inv_wait_reg[s*CORES+:CORES] & ~(CORES'(1) << excl_tgt)) != '0
            && (inv_set_reg[s] ? set_of(inv_la_reg[s*LA_W+:LA_W]) == set_of(excl_la)
                               : inv_la_reg[s*LA_W+:LA_W] == excl_la)) begin
          excl_early = 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // Unique entries written by a lookup
  // ==========================================================================

  wire sf_request = sf_op == `CVH_REQ_READ_SHARED || sf_op == `CVH_REQ_READ_UNIQUE
                    || sf_op == `CVH_REQ_MAKE_UNIQUE;
  wire sf_u_other = sf_lookup && sf_write_new && sf_request && sf_new_state == `CVH_SF_U
                    && sf_new_presence != (CORES'(1) << sf_src);

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifdef FORMAL
  always @(posedge clk) begin
    if (rst_n) begin
      a_line_one_owner : assert (!owner_clash);
      a_grant_table_room : assert (!gr_overflow_reg);
      a_grant_line_unsnooped : assert (!grant_snooped);
      a_grant_line_no_msg : assert (!grant_msg_other);
      a_grant_line_no_data : assert (!grant_dat_other);
      a_excl_after_inval : assert (!excl_early);
      a_sf_unique_owner : assert (!sf_u_other);
    end
  end
`else
  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  a_line_one_owner :
  assert property (!owner_clash)
  else
    $error(
        "%m: two owners of one line in the previous cycle (trk-trk, trk-ack, trk-lb, ack-ack, ack-lb, lb-lb, recall, recovery: %b)",
        clash_reg
    );

  a_grant_table_room :
  assert property (!gr_overflow_reg)
  else $error("%m: more Grants wait for CompAck than the checker holds");

  a_grant_line_unsnooped :
  assert property (!grant_snooped)
  else $error("%m: snoop %0d to line %0h before the CompAck of its Grant", m_snp_opcode, snp_la);

  a_grant_line_no_msg :
  assert property (!grant_msg_other)
  else $error("%m: message %0d to core %0d for line %0h before the CompAck of its Grant",
              m_rsp_opcode, m_rsp_tgt, msg_la);

  a_grant_line_no_data :
  assert property (!grant_dat_other)
  else $error("%m: data to core %0d for line %0h before the CompAck of its Grant", m_dat_tgt,
              dat_la);

  a_excl_after_inval :
  assert property (!excl_early)
  else $error("%m: exclusive grant to core %0d for line %0h before every invalidation answered",
              excl_tgt, excl_la);

  a_sf_unique_owner :
  assert property (!sf_u_other)
  else $error("%m: lookup by core %0d writes U with presence %0h", sf_src, sf_new_presence);
`endif

endmodule

`ifndef FORMAL
bind cvh_slice cvh_owner_chk #(
    .SF_SETS  (SF_SETS),
    .TRACKERS (TRACKERS),
    .VICTIMS  (VICTIMS),
    .LINE_BUFS(LINE_BUFS),
    .ACKS     (ACKS)
) u_owner_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .trk_live      (u_tracker.live),
    .trk_chain     (u_tracker.u_entry.chain_reg),
    .trk_wack      (u_tracker.u_entry.wack_reg),
    .trk_wlb       (u_tracker.u_entry.wlb_reg),
    .trk_wvic      (u_tracker.u_entry.wvic_reg),
    .trk_resolved  (u_tracker.u_flow.resolved_reg),
    .trk_la        (trk_la),
    .ack_valid     (u_tracker.u_ack.valid_reg),
    .ack_la        (u_tracker.u_ack.la_reg),
    .lb_det        (lb_held),
    .lb_la         (lb_la),
    .vic_recalling (vic_recalling),
    .vic_la        (vic_la),
    .rcv_state     (u_recover.state_reg),
    .rcv_set       (u_recover.active_set_reg),
    .sf_lookup     (u_sf.p4_lookup),
    .sf_write_new  (u_sf.p4_write_new),
    .sf_op         (u_sf.p4_op_reg),
    .sf_src        (u_sf.p4_src_reg),
    .sf_new_state  (u_sf.p4_new_entry[`CVH_LA_W-3-$clog2(SF_SETS)+:`CVH_STATE_W]),
    .sf_new_presence(u_sf.p4_new_entry[`CVH_LA_W-3-$clog2(SF_SETS)+`CVH_STATE_W+:`CVH_CORES]),
    .msg_sent_valid(msg_sent_valid),
    .msg_sent_trk  (msg_sent_trk),
    .fg_sent_valid (fg_sent_valid),
    .fg_sent_trk   (fg_sent_trk),
    .m_snp_valid   (m_snp_valid),
    .m_snp_ready   (m_snp_ready),
    .m_snp_opcode  (m_snp_opcode),
    .m_snp_la      (m_snp_addr[`CVH_PA_W-1:`CVH_LINE_OFS_W]),
    .m_snp_targets (m_snp_targets),
    .m_snp_htid    (m_snp_htid),
    .m_rsp_valid   (m_rsp_valid),
    .m_rsp_ready   (m_rsp_ready),
    .m_rsp_opcode  (m_rsp_opcode),
    .m_rsp_tgt     (m_rsp_tgt),
    .m_rsp_txn     (m_rsp_txn),
    .m_dat_valid   (m_dat_valid),
    .m_dat_ready   (m_dat_ready),
    .m_dat_opcode  (m_dat_opcode),
    .m_dat_tgt     (m_dat_tgt),
    .m_dat_txn     (m_dat_txn),
    .m_dat_htid    (m_dat_htid),
    .m_dat_state   (m_dat_state),
    .m_dat_beat    (m_dat_beat),
    .s_rsp_valid   (s_rsp_valid),
    .s_rsp_ready   (s_rsp_ready),
    .s_rsp_slot_valid(s_rsp_slot_valid),
    .s_rsp_opcode  (s_rsp_opcode),
    .s_rsp_htid    (s_rsp_htid),
    .s_rsp_src     (s_rsp_src),
    .s_dat_valid   (s_dat_valid),
    .s_dat_ready   (s_dat_ready),
    .s_dat_opcode  (s_dat_opcode),
    .s_dat_htid    (s_dat_htid),
    .s_dat_src     (s_dat_src),
    .s_dat_beat    (s_dat_beat)
);
`endif
