// ============================================================================
// tb_regs.sv
// Unit testbench of the register block and error records
// ============================================================================
`include "cvh_defs.vh"
`include "cvh_regs.vh"

module tb_regs #(
    parameter SF_SETS   = 256,
    parameter MEM_READS = 48,
    parameter TRACKERS  = 64,
    parameter VICTIMS   = 64
);

  localparam SET_W = $clog2(SF_SETS);
  localparam SLICES = `CVH_SLICES;
  localparam CLASSES = 10;
  localparam DATA_W = 32;
  localparam HALF = 5;
  localparam MAX_WAITS = 4;
  localparam HOLD_LIMIT = 200;

  // ==========================================================================
  // Expected map, written from the specification
  // ==========================================================================

  localparam [15:0] A_CTRL = 16'h0000;
  localparam [15:0] A_SCRUB_RATE = 16'h0004;
  localparam [15:0] A_MEM_RETRY = 16'h0008;
  localparam [15:0] A_TIMEOUT = 16'h000C;
  localparam [15:0] A_INJ_CTRL = 16'h0010;
  localparam [15:0] A_INJ_INTERVAL = 16'h0014;
  localparam [15:0] A_INJ_POS = 16'h0018;
  localparam [15:0] A_IRQ_STATUS = 16'h0020;
  localparam [15:0] A_IRQ_ENABLE = 16'h0024;
  localparam [15:0] A_IRQ_RAW = 16'h0028;
  localparam [15:0] A_INIT_STATUS = 16'h002C;
  localparam [15:0] A_ID = 16'h0040;
  localparam [15:0] A_ID_SIZES = 16'h0044;
  localparam [15:0] A_ID_PAIR[2] = '{A_ID, A_ID_SIZES};

  localparam [7:0] O_REC_INFO = 8'h00;
  localparam [7:0] O_REC_ADDR_LO = 8'h04;
  localparam [7:0] O_REC_ADDR_HI = 8'h08;
  localparam [7:0] O_COUNT = 8'h0C;
  localparam [7:0] O_SLICE_STATUS = 8'hA0;

  localparam C_SF_CORR = 0;
  localparam C_SF_UNCORR = 1;
  localparam C_DB_CORR = 2;
  localparam C_DB_UNCORR = 3;
  localparam C_MEM_WR_FAIL = 6;
  localparam C_PROTO = 8;
  localparam C_TIMEOUT = 9;

  localparam U_SF_PASS = 0;
  localparam U_LINE_BUFFER = 2;
  localparam U_VICTIM_DATA = 3;
  localparam U_MEM_WRITE = 5;
  localparam U_TRACKER = 6;
  localparam U_INGRESS = 7;
  localparam U_RSP_INTAKE = 8;
  localparam U_DAT_INTAKE = 9;

  localparam [31:0] IRQ_ENABLE_RESET = 32'h3EA;

  // Identification: block 0x4356, version 1.0, then the build's sizes
  localparam [31:0] ID_VALUE = 32'h4356_0100;

  function automatic logic [31:0] id_sizes_value();
    int sets_log2 = 0;
    while ((1 << sets_log2) < SF_SETS) sets_log2++;
    return {8'(MEM_READS), 8'(VICTIMS), 8'(TRACKERS), 4'(sets_log2), 4'd8};
  endfunction

  typedef struct {
    logic [15:0] addr;
    logic [31:0] reset;
    logic [31:0] writable;
    string       name;
  } global_t;

  global_t rw_regs[8] = '{
      '{A_CTRL, 32'h0000_0003, 32'h0000_0003, "CTRL"},
      '{A_SCRUB_RATE, 32'h0000_0400, 32'h0000_FFFF, "SCRUB_RATE"},
      '{A_MEM_RETRY, 32'h0000_0001, 32'h0000_000F, "MEM_RETRY"},
      '{A_TIMEOUT, 32'h0000_0100, 32'h0000_FFFF, "TIMEOUT"},
      '{A_INJ_CTRL, 32'h0000_0000, 32'h0000_FF3F, "INJ_CTRL"},
      '{A_INJ_INTERVAL, 32'h0000_03E8, 32'h0000_FFFF, "INJ_INTERVAL"},
      '{A_INJ_POS, 32'h0000_0000, 32'h0000_0F7F, "INJ_POS"},
      '{A_IRQ_ENABLE, IRQ_ENABLE_RESET, 32'h0000_03FF, "IRQ_ENABLE"}
  };

  // Error pulse inputs of one slice, in port order
  localparam SOURCES = 12;
  localparam S_SF_CORR = 0;
  localparam S_SF_UNCORR = 1;
  localparam S_LB_CORR = 2;
  localparam S_LB_UNCORR = 3;
  localparam S_VD_CORR = 4;
  localparam S_VD_UNCORR = 5;
  localparam S_INGRESS_PROTO = 6;
  localparam S_TRACKER_PROTO = 7;
  localparam S_SNOOP_PROTO = 8;
  localparam S_VICTIM_PROTO = 9;
  localparam S_VICTIM_WRITE = 10;
  localparam S_TIMEOUT = 11;

  typedef struct {
    string name;
    int    class_code;
    int    unit;
  } source_t;

  source_t sources[SOURCES] = '{
      '{"sf_corr", C_SF_CORR, U_SF_PASS},
      '{"sf_uncorr", C_SF_UNCORR, U_SF_PASS},
      '{"lb_corr", C_DB_CORR, U_LINE_BUFFER},
      '{"lb_uncorr", C_DB_UNCORR, U_LINE_BUFFER},
      '{"vd_corr", C_DB_CORR, U_VICTIM_DATA},
      '{"vd_uncorr", C_DB_UNCORR, U_VICTIM_DATA},
      '{"ingress_proto", C_PROTO, U_INGRESS},
      '{"tracker_proto", C_PROTO, U_RSP_INTAKE},
      '{"snoop_proto", C_PROTO, U_RSP_INTAKE},
      '{"victim_proto", C_PROTO, U_DAT_INTAKE},
      '{"victim_write", C_MEM_WR_FAIL, U_MEM_WRITE},
      '{"timeout", C_TIMEOUT, U_TRACKER}
  };

  // ==========================================================================
  // Design under test
  // ==========================================================================

  logic clk = 1'b0;
  logic rst_n;
  logic psel;
  logic penable;
  logic pwrite;
  logic [15:0] paddr;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  wire pready;
  wire [31:0] prdata;
  wire pslverr;
  logic [SLICES-1:0] init_done;
  logic inj_done;
  logic [SOURCES-1:0] pulse[SLICES];
  logic [SET_W-1:0] sf_set[SLICES];
  logic [`CVH_TRK_W-1:0] timeout_trk[SLICES];
  // Full reports driven straight into a slot, for record detail and counts
  logic [`CVH_ERR_SLOTS*`CVH_ERR_REP_W-1:0] direct[SLICES];

  wire [SLICES-1:0] win_valid;
  wire win_write;
  wire [7:0] win_offset;
  wire [31:0] win_wdata;
  wire [3:0] win_wstrb;
  wire [SLICES*DATA_W-1:0] win_rdata;
  wire [SLICES*CLASSES-1:0] err_event;

  wire scrub_en;
  wire timeout_en;
  wire [15:0] scrub_rate;
  wire [3:0] mem_retry;
  wire [15:0] timeout_limit;
  wire inj_arm;
  wire [1:0] inj_target;
  wire inj_double;
  wire inj_repeat;
  wire inj_random;
  wire [7:0] inj_slices;
  wire [15:0] inj_interval;
  wire [6:0] inj_bit;
  wire [3:0] inj_word;
  wire irq_error;
  wire irq_timeout;

  always #HALF clk = ~clk;

  cvh_regs #(
      .SF_SETS  (SF_SETS),
      .MEM_READS(MEM_READS),
      .TRACKERS (TRACKERS),
      .VICTIMS  (VICTIMS)
  ) u_regs (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_apb_psel     (psel),
      .s_apb_penable  (penable),
      .s_apb_pwrite   (pwrite),
      .s_apb_paddr    (paddr),
      .s_apb_pwdata   (pwdata),
      .s_apb_pstrb    (pstrb),
      .s_apb_pprot    (pprot),
      .s_apb_pready   (pready),
      .s_apb_prdata   (prdata),
      .s_apb_pslverr  (pslverr),
      .slice_init_done(init_done),
      .err_event      (err_event),
      .win_valid      (win_valid),
      .win_write      (win_write),
      .win_offset     (win_offset),
      .win_wdata      (win_wdata),
      .win_wstrb      (win_wstrb),
      .win_rdata      (win_rdata),
      .scrub_en       (scrub_en),
      .timeout_en     (timeout_en),
      .scrub_rate     (scrub_rate),
      .mem_retry      (mem_retry),
      .timeout_limit  (timeout_limit),
      .inj_arm        (inj_arm),
      .inj_target     (inj_target),
      .inj_double     (inj_double),
      .inj_repeat     (inj_repeat),
      .inj_random     (inj_random),
      .inj_slices     (inj_slices),
      .inj_interval   (inj_interval),
      .inj_bit        (inj_bit),
      .inj_word       (inj_word),
      .inj_done       (inj_done),
      .irq_error      (irq_error),
      .irq_timeout    (irq_timeout)
  );

  // Each pulse becomes a report in its slot, with the detail the slice gives
  function automatic logic [`CVH_ERR_REP_W-1:0] pulse_report(
      input logic valid, input logic [3:0] class_code, input logic [3:0] unit,
      input logic htid_valid, input logic [`CVH_HTID_W-1:0] htid, input logic [`CVH_LA_W-1:0] la);
    return {la, 1'b0, 4'd0, htid_valid, htid, 8'd0, unit, 4'd1, class_code, valid};
  endfunction

  genvar k;
  generate
    for (k = 0; k < SLICES; k = k + 1) begin : g_err
      logic [`CVH_ERR_SLOTS*`CVH_ERR_REP_W-1:0] reports;
      logic [`CVH_LA_W-1:0] sf_la;

      always_comb begin
        sf_la = {{(`CVH_LA_W - SET_W - 3) {1'b0}}, sf_set[k], 3'b000};
        reports = '0;
        reports[`CVH_ERR_SLOT_SF_CORR*`CVH_ERR_REP_W+:`CVH_ERR_REP_W] =
            pulse_report(pulse[k][S_SF_CORR], `CVH_ERR_CLASS_SF_CORR, `CVH_ERR_UNIT_SF_PASS, 0, 0, sf_la);
        reports[`CVH_ERR_SLOT_SF_UNCORR*`CVH_ERR_REP_W+:`CVH_ERR_REP_W] =
            pulse_report(pulse[k][S_SF_UNCORR], `CVH_ERR_CLASS_SF_UNCORR, `CVH_ERR_UNIT_SF_PASS, 0, 0, sf_la);
        reports[`CVH_ERR_SLOT_LB_CORR*`CVH_ERR_REP_W+:`CVH_ERR_REP_W] =
            pulse_report(pulse[k][S_LB_CORR], `CVH_ERR_CLASS_DB_CORR, `CVH_ERR_UNIT_LINE_BUFFER, 0, 0, 0);
        reports[`CVH_ERR_SLOT_LB_UNCORR*`CVH_ERR_REP_W+:`CVH_ERR_REP_W] =
            pulse_report(pulse[k][S_LB_UNCORR], `CVH_ERR_CLASS_DB_UNCORR, `CVH_ERR_UNIT_LINE_BUFFER, 0, 0, 0);
        reports[`CVH_ERR_SLOT_VD_CORR*`CVH_ERR_REP_W+:`CVH_ERR_REP_W] =
            pulse_report(pulse[k][S_VD_CORR], `CVH_ERR_CLASS_DB_CORR, `CVH_ERR_UNIT_VICTIM_DATA, 0, 0, 0);
        reports[`CVH_ERR_SLOT_VD_UNCORR*`CVH_ERR_REP_W+:`CVH_ERR_REP_W] =
            pulse_report(pulse[k][S_VD_UNCORR], `CVH_ERR_CLASS_DB_UNCORR, `CVH_ERR_UNIT_VICTIM_DATA, 0, 0, 0);
        reports[`CVH_ERR_SLOT_MEM_WRITE*`CVH_ERR_REP_W+:`CVH_ERR_REP_W] =
            pulse_report(pulse[k][S_VICTIM_WRITE], `CVH_ERR_CLASS_MEM_WR_FAIL, `CVH_ERR_UNIT_MEM_WRITE, 0, 0, 0);
        reports[`CVH_ERR_SLOT_TIMEOUT*`CVH_ERR_REP_W+:`CVH_ERR_REP_W] =
            pulse_report(pulse[k][S_TIMEOUT], `CVH_ERR_CLASS_TIMEOUT, `CVH_ERR_UNIT_TRACKER, 1,
                         {2'b00, timeout_trk[k]}, 0);
        reports[`CVH_ERR_SLOT_INGRESS*`CVH_ERR_REP_W+:`CVH_ERR_REP_W] =
            pulse_report(pulse[k][S_INGRESS_PROTO], `CVH_ERR_CLASS_PROTO, `CVH_ERR_UNIT_INGRESS, 0, 0, 0);
        reports[`CVH_ERR_SLOT_RSP_SNOOP*`CVH_ERR_REP_W+:`CVH_ERR_REP_W] =
            pulse_report(pulse[k][S_SNOOP_PROTO], `CVH_ERR_CLASS_PROTO, `CVH_ERR_UNIT_RSP_INTAKE, 0, 0, 0);
        reports[`CVH_ERR_SLOT_RSP_TRK*`CVH_ERR_REP_W+:`CVH_ERR_REP_W] =
            pulse_report(pulse[k][S_TRACKER_PROTO], `CVH_ERR_CLASS_PROTO, `CVH_ERR_UNIT_RSP_INTAKE, 0, 0, 0);
        reports[`CVH_ERR_SLOT_DAT*`CVH_ERR_REP_W+:`CVH_ERR_REP_W] =
            pulse_report(pulse[k][S_VICTIM_PROTO], `CVH_ERR_CLASS_PROTO, `CVH_ERR_UNIT_DAT_INTAKE, 0, 0, 0);
        for (int d = 0; d < `CVH_ERR_SLOTS; d++) begin
          if (direct[k][d*`CVH_ERR_REP_W+:`CVH_ERR_REP_W] != '0) begin
            reports[d*`CVH_ERR_REP_W+:`CVH_ERR_REP_W] = direct[k][d*`CVH_ERR_REP_W+:`CVH_ERR_REP_W];
          end
        end
      end

      cvh_err u_err (
          .clk                    (clk),
          .rst_n                  (rst_n),
          .init_done              (init_done[k]),
          .err_reports            (reports),
          .status_recovering      (1'b0),
          .status_poison_all      (1'b0),
          .status_flt_used        (4'd0),
          .win_valid              (win_valid[k]),
          .win_write              (win_write),
          .win_offset             (win_offset),
          .win_wdata              (win_wdata),
          .win_wstrb              (win_wstrb),
          .win_rdata              (win_rdata[k*DATA_W+:DATA_W]),
          .err_event              (err_event[k*CLASSES+:CLASSES])
      );
    end
  endgenerate

  // ==========================================================================
  // Checks and bookkeeping
  // ==========================================================================

  int    errors;
  int    passed;
  int    failed;
  int    seed;
  string test_name;

  task automatic check(input bit condition, input string message);
    if (!condition) begin
      errors++;
      if (errors <= 12) $display("ERROR %s: %s", test_name, message);
    end
  endtask

  function automatic bit is_window(input logic [15:0] addr);
    return addr >= 16'h1000 && addr < 16'h1800;
  endfunction

  function automatic logic [15:0] slice_addr(input int slice, input logic [7:0] offset);
    return 16'h1000 + 16'(slice) * 16'h0100 + 16'(offset);
  endfunction

  function automatic logic [15:0] rec_addr(input int slice, input int class_code,
                                           input logic [7:0] offset);
    return slice_addr(slice, 8'(class_code * 16) + offset);
  endfunction

  // ==========================================================================
  // APB requester
  // ==========================================================================

  // Starts at a falling edge and returns at a falling edge. The outputs are
  // sampled one unit before the rising edge that completes the transfer.
  task automatic apb(input bit write, input logic [15:0] addr, input logic [31:0] wdata,
                     input logic [3:0] strb, output logic [31:0] rdata, output bit slverr,
                     output int waits);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = addr;
    pwdata  = write ? wdata : 32'h0;
    pstrb   = write ? strb : 4'h0;
    pprot   = 3'($urandom);
    @(negedge clk);
    penable = 1'b1;
    waits   = 0;
    forever begin
      #(HALF - 1);
      if (pready) break;
      waits++;
      if (waits > HOLD_LIMIT) begin
        check(0, $sformatf("no pready for %h", addr));
        break;
      end
      @(negedge clk);
    end
    rdata  = prdata;
    slverr = pslverr;
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
  endtask

  task automatic rd(input logic [15:0] addr, output logic [31:0] data);
    bit slverr;
    int waits;
    apb(1'b0, addr, 32'h0, 4'h0, data, slverr, waits);
    check(!slverr, $sformatf("read of %h answered PSLVERR", addr));
    if (is_window(addr)) begin
      check(waits <= MAX_WAITS, $sformatf("read of %h took %0d wait states", addr, waits));
    end else begin
      check(waits == 0, $sformatf("read of %h took %0d wait states", addr, waits));
    end
  endtask

  task automatic wr(input logic [15:0] addr, input logic [31:0] data,
                    input logic [3:0] strb = 4'hF);
    logic [31:0] unused;
    bit          slverr;
    int          waits;
    apb(1'b1, addr, data, strb, unused, slverr, waits);
    check(!slverr, $sformatf("write of %h answered PSLVERR", addr));
    if (is_window(addr)) begin
      check(waits <= MAX_WAITS, $sformatf("write of %h took %0d wait states", addr, waits));
    end else begin
      check(waits == 0, $sformatf("write of %h took %0d wait states", addr, waits));
    end
  endtask

  task automatic expect_rd(input logic [15:0] addr, input logic [31:0] expected, input string what);
    logic [31:0] data;
    rd(addr, data);
    check(data === expected, $sformatf("%s at %h read %h, expected %h", what, addr, data, expected
          ));
  endtask

  // ==========================================================================
  // Error pulses
  // ==========================================================================

  task automatic idle(input int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  // Drives the pulses for one cycle from the current falling edge
  task automatic pulse_now(input int slice, input logic [SOURCES-1:0] mask,
                           input logic [SET_W-1:0] set = '0, input logic [`CVH_TRK_W-1:0] trk = '0);
    pulse[slice]       = mask;
    sf_set[slice]      = set;
    timeout_trk[slice] = trk;
    @(negedge clk);
    pulse[slice]       = '0;
    sf_set[slice]      = SET_W'($urandom);
    timeout_trk[slice] = `CVH_TRK_W'($urandom);
  endtask

  task automatic pulse_and_settle(input int slice, input logic [SOURCES-1:0] mask,
                                  input logic [SET_W-1:0] set = '0,
                                  input logic [`CVH_TRK_W-1:0] trk = '0);
    pulse_now(slice, mask, set, trk);
    idle(2);
  endtask

  // ==========================================================================
  // Reset
  // ==========================================================================

  task automatic apply_reset(input bit initialized = 1'b1);
    psel      = 1'b0;
    penable   = 1'b0;
    pwrite    = 1'b0;
    paddr     = 16'($urandom);
    pwdata    = $urandom;
    pstrb     = 4'($urandom);
    pprot     = 3'h0;
    inj_done  = 1'b0;
    init_done = '0;
    for (int s = 0; s < SLICES; s++) begin
      pulse[s]       = '0;
      direct[s]      = '0;
      sf_set[s]      = SET_W'($urandom);
      timeout_trk[s] = `CVH_TRK_W'($urandom);
    end
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    if (initialized) init_done = '1;
    @(negedge clk);
  endtask

  // Every register of the map at its reset value, with all slices initialized
  task automatic check_reset_values;
    foreach (rw_regs[i]) expect_rd(rw_regs[i].addr, rw_regs[i].reset, rw_regs[i].name);
    expect_rd(A_IRQ_STATUS, 32'h0, "IRQ_STATUS");
    expect_rd(A_IRQ_RAW, 32'h0, "IRQ_RAW");
    expect_rd(A_INIT_STATUS, 32'h1FF, "INIT_STATUS");
    expect_rd(A_ID, ID_VALUE, "ID");
    expect_rd(A_ID_SIZES, id_sizes_value(), "ID_SIZES");
    for (int s = 0; s < SLICES; s++) begin
      for (int c = 0; c < CLASSES; c++) begin
        expect_rd(rec_addr(s, c, O_REC_INFO), 32'h0, "REC_INFO");
        expect_rd(rec_addr(s, c, O_REC_ADDR_LO), 32'h0, "REC_ADDR_LO");
        expect_rd(rec_addr(s, c, O_REC_ADDR_HI), 32'h0, "REC_ADDR_HI");
        expect_rd(rec_addr(s, c, O_COUNT), 32'h0, "COUNT");
      end
      expect_rd(slice_addr(s, O_SLICE_STATUS), 32'h1, "SLICE_STATUS");
    end
    check(!irq_error && !irq_timeout, "interrupt raised after reset");
  endtask

  // ==========================================================================
  // Tests
  // ==========================================================================

  task automatic test_reset_values;
    check_reset_values();
    check(scrub_en && timeout_en, "CTRL outputs after reset");
    check(scrub_rate == 16'h0400 && mem_retry == 4'd1 && timeout_limit == 16'h0100,
          "scrub, retry and timeout outputs after reset");
    check(
        !inj_arm && inj_target == 2'd0 && !inj_double && !inj_repeat && !inj_random &&
          inj_slices == 8'h0 && inj_interval == 16'd1000 && inj_bit == 7'd0 && inj_word == 4'd0,
        "injection outputs after reset");
  endtask

  task automatic test_access_types;
    logic [31:0] value;
    logic [31:0] expected;
    logic [31:0] mask;
    logic [ 3:0] strb;

    // RW fields, reserved bits and byte strobes
    foreach (rw_regs[i]) begin
      wr(rw_regs[i].addr, 32'hFFFF_FFFF);
      expect_rd(rw_regs[i].addr, rw_regs[i].writable, {rw_regs[i].name, " all ones"});
      wr(rw_regs[i].addr, 32'h0);
      expect_rd(rw_regs[i].addr, 32'h0, {rw_regs[i].name, " all zeros"});
      expected = 32'h0;
      repeat (6) begin
        value = $urandom;
        strb  = 4'($urandom);
        mask  = {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
        wr(rw_regs[i].addr, value, strb);
        expected = ((expected & ~mask) | (value & mask)) & rw_regs[i].writable;
        expect_rd(rw_regs[i].addr, expected, {rw_regs[i].name, " strobes"});
      end
    end

    // Control outputs follow their fields
    wr(A_CTRL, 32'h2);
    wr(A_SCRUB_RATE, 32'h1234);
    wr(A_MEM_RETRY, 32'h7);
    wr(A_TIMEOUT, 32'hBEEF);
    wr(A_INJ_CTRL, 32'h5A2D);
    wr(A_INJ_INTERVAL, 32'h0042);
    wr(A_INJ_POS, 32'h0B55);
    check(!scrub_en && timeout_en, "CTRL outputs");
    check(scrub_rate == 16'h1234 && mem_retry == 4'h7 && timeout_limit == 16'hBEEF,
          "scrub, retry and timeout outputs");
    check(
        inj_arm && inj_target == 2'd2 && inj_double && !inj_repeat && inj_random &&
          inj_slices == 8'h5A,
        "INJ_CTRL outputs");
    check(inj_interval == 16'h0042 && inj_bit == 7'h55 && inj_word == 4'hB, "INJ outputs");

    // ARM is cleared by the block, and a write in the same cycle wins
    inj_done = 1'b1;
    idle(1);
    inj_done = 1'b0;
    expect_rd(A_INJ_CTRL, 32'h5A2C, "INJ_CTRL after injection");
    check(!inj_arm, "inj_arm after injection");
    fork
      wr(A_INJ_CTRL, 32'h5A2D);
      begin
        @(negedge clk);
        inj_done = 1'b1;
        @(negedge clk);
        inj_done = 1'b0;
      end
    join
    expect_rd(A_INJ_CTRL, 32'h5A2D, "INJ_CTRL written while injection ends");

    // Read-only registers ignore writes
    wr(A_IRQ_RAW, 32'hFFFF_FFFF);
    expect_rd(A_IRQ_RAW, 32'h0, "IRQ_RAW after write");
    wr(A_INIT_STATUS, 32'h0);
    expect_rd(A_INIT_STATUS, 32'h1FF, "INIT_STATUS after write");
    wr(A_IRQ_STATUS, 32'hFFFF_FFFF);
    expect_rd(A_IRQ_STATUS, 32'h0, "IRQ_STATUS after write");
    for (int s = 0; s < SLICES; s++) begin
      for (int c = 0; c < CLASSES; c += 3) begin
        wr(rec_addr(s, c, O_REC_INFO), 32'hFFFF_FFFE);
        wr(rec_addr(s, c, O_REC_ADDR_LO), 32'hFFFF_FFFF);
        wr(rec_addr(s, c, O_REC_ADDR_HI), 32'hFFFF_FFFF);
        expect_rd(rec_addr(s, c, O_REC_INFO), 32'h0, "REC_INFO after write");
        expect_rd(rec_addr(s, c, O_REC_ADDR_LO), 32'h0, "REC_ADDR_LO after write");
        expect_rd(rec_addr(s, c, O_REC_ADDR_HI), 32'h0, "REC_ADDR_HI after write");
      end
      wr(slice_addr(s, O_SLICE_STATUS), 32'h0);
      expect_rd(slice_addr(s, O_SLICE_STATUS), 32'h1, "SLICE_STATUS after write");
    end
  endtask

  // Values that a stray write could disturb
  task automatic snapshot(ref logic [31:0] values[$]);
    logic [31:0] data;
    logic [15:0] addresses[$] = '{
        slice_addr(0, O_REC_INFO),
        slice_addr(0, O_COUNT),
        slice_addr(7, O_REC_INFO),
        slice_addr(7, O_COUNT),
        A_IRQ_RAW
    };
    foreach (rw_regs[i]) addresses.push_back(rw_regs[i].addr);
    foreach (addresses[i]) begin
      rd(addresses[i], data);
      values.push_back(data);
    end
  endtask

  task automatic test_slverr;
    logic [15:0] bad[$] = '{
        16'h001C,
        16'h0030,
        16'h0034,
        16'h003C,
        16'h0048,
        16'h0100,
        16'h0800,
        16'h0FFC,
        16'h10A4,
        16'h10FC,
        16'h13B0,
        16'h17A4,
        16'h17FC,
        16'h1800,
        16'h2000,
        16'h8000,
        16'hFFFC,
        16'h0001,
        16'h0002,
        16'h0003,
        16'h0021,
        16'h002E,
        16'h1001,
        16'h100D,
        16'h10A2,
        16'h1703
    };
    logic [31:0] data;
    logic [31:0] initial_values[$];
    logic [31:0] final_values[$];
    bit slverr;
    int waits;

    // Values that neither a stray write of zeros nor one of ones leaves
    foreach (rw_regs[i]) wr(rw_regs[i].addr, 32'h5A5A_5A5A);
    pulse_and_settle(0, 12'hFFF, 8'h5A, 6'h15);
    pulse_and_settle(7, 12'hFFF, 8'hA5, 6'h2A);

    snapshot(initial_values);

    foreach (bad[i]) begin
      apb(1'b0, bad[i], 32'h0, 4'h0, data, slverr, waits);
      check(slverr, $sformatf("read of %h did not answer PSLVERR", bad[i]));
      check(waits == 0, $sformatf("read of %h took %0d wait states", bad[i], waits));
      apb(1'b1, bad[i], 32'h0, 4'hF, data, slverr, waits);
      check(slverr, $sformatf("write of %h did not answer PSLVERR", bad[i]));
      check(waits == 0, $sformatf("write of %h took %0d wait states", bad[i], waits));
      apb(1'b1, bad[i], 32'hFFFF_FFFF, 4'hF, data, slverr, waits);
      check(slverr, $sformatf("write of %h did not answer PSLVERR", bad[i]));
    end

    snapshot(final_values);
    foreach (initial_values[i]) begin
      check(initial_values[i] === final_values[i], $sformatf(
            "register %0d changed by a failed transfer", i));
    end
  endtask

  // The identification words hold through writes of every pattern and strobe
  task automatic test_id;
    logic [31:0] data;
    logic [31:0] initial_values[$];
    logic [31:0] final_values[$];
    logic [31:0] patterns[$] = '{32'h0, 32'hFFFF_FFFF, ~ID_VALUE, 32'h5A5A_A5A5};
    bit          slverr;
    int          waits;

    $display("INFO ID %h, ID_SIZES %h at %0d sets, %0d trackers, %0d victim entries, %0d reads",
             ID_VALUE, id_sizes_value(), SF_SETS, TRACKERS, VICTIMS, MEM_READS);
    foreach (rw_regs[i]) wr(rw_regs[i].addr, 32'hA5A5_5A5A);
    pulse_and_settle(4, 12'h0F0, 8'h33, 6'h0C);
    snapshot(initial_values);

    repeat (4) patterns.push_back($urandom);
    foreach (patterns[i]) begin
      foreach (A_ID_PAIR[j]) begin
        apb(1'b1, A_ID_PAIR[j], patterns[i], 4'hF, data, slverr, waits);
        check(!slverr && waits == 0, $sformatf("write of %h: PSLVERR %0d, %0d waits",
                                               A_ID_PAIR[j], slverr, waits));
        apb(1'b1, A_ID_PAIR[j], ~patterns[i], 4'($urandom), data, slverr, waits);
        check(!slverr && waits == 0, $sformatf("strobed write of %h", A_ID_PAIR[j]));
        apb(1'b0, A_ID_PAIR[j], 32'h0, 4'h0, data, slverr, waits);
        check(!slverr && waits == 0, $sformatf("read of %h: PSLVERR %0d, %0d waits",
                                               A_ID_PAIR[j], slverr, waits));
        check(data === (j == 0 ? ID_VALUE : id_sizes_value()), $sformatf(
              "%h read %h after writing %h", A_ID_PAIR[j], data, patterns[i]));
      end
    end

    snapshot(final_values);
    foreach (initial_values[i]) begin
      check(initial_values[i] === final_values[i], $sformatf(
            "register %0d changed by a write to an identification register", i));
    end
  endtask

  task automatic test_wait_states;
    logic [31:0] data;
    bit          slverr;
    int          waits;
    int          longest;

    // Global registers answer at once, back to back
    foreach (rw_regs[i]) begin
      apb(1'b0, rw_regs[i].addr, 32'h0, 4'h0, data, slverr, waits);
      check(waits == 0 && !slverr, $sformatf("%s read waited %0d", rw_regs[i].name, waits));
      apb(1'b1, rw_regs[i].addr, data, 4'hF, data, slverr, waits);
      check(waits == 0 && !slverr, $sformatf("%s write waited %0d", rw_regs[i].name, waits));
    end
    apb(1'b0, A_INIT_STATUS, 32'h0, 4'h0, data, slverr, waits);
    check(waits == 0, "INIT_STATUS read waited");

    // Slice windows within four wait states, back to back and across slices
    longest = 0;
    for (int s = 0; s < SLICES; s++) begin
      for (int c = 0; c < CLASSES; c++) begin
        apb(1'b0, rec_addr(s, c, O_COUNT), 32'h0, 4'h0, data, slverr, waits);
        longest = waits > longest ? waits : longest;
        apb(1'b1, rec_addr(s, c, O_COUNT), 32'h0, 4'hF, data, slverr, waits);
        longest = waits > longest ? waits : longest;
      end
      apb(1'b0, slice_addr(s, O_SLICE_STATUS), 32'h0, 4'h0, data, slverr, waits);
      longest = waits > longest ? waits : longest;
      check(data == 32'h1, "SLICE_STATUS read back to back");
    end
    check(longest <= MAX_WAITS, $sformatf("slice window took %0d wait states", longest));
    $display("INFO slice window wait states: %0d", longest);

    // Alternating global and window reads return their own data
    for (int s = 0; s < SLICES; s++) begin
      expect_rd(slice_addr(s, O_SLICE_STATUS), 32'h1, "SLICE_STATUS");
      expect_rd(A_SCRUB_RATE, 32'h0400, "SCRUB_RATE");
    end
  endtask

  task automatic test_init_hold;
    logic [31:0] data;
    bit          slverr;
    int          waits;

    // Global registers answer while the slices initialize
    expect_rd(A_INIT_STATUS, 32'h0, "INIT_STATUS while initializing");
    expect_rd(A_CTRL, 32'h3, "CTRL while initializing");
    wr(A_SCRUB_RATE, 32'h0055);
    expect_rd(A_SCRUB_RATE, 32'h0055, "SCRUB_RATE while initializing");

    // A window access is held until its slice has initialized
    fork
      begin
        apb(1'b0, slice_addr(3, O_SLICE_STATUS), 32'h0, 4'h0, data, slverr, waits);
      end
      begin
        idle(25);
        check(!pready, "pready before the slice initialized");
        init_done[3] = 1'b1;
      end
    join
    check(!slverr && data == 32'h1, $sformatf("held read returned %h", data));
    check(waits >= 25 && waits <= 25 + MAX_WAITS, $sformatf("held read waited %0d", waits));
    expect_rd(A_INIT_STATUS, 32'h008, "INIT_STATUS with slice 3 done");

    // A held write takes effect once the slice is ready
    pulse_and_settle(5, 1 << S_INGRESS_PROTO);
    fork
      apb(1'b1, rec_addr(5, C_PROTO, O_COUNT), 32'h0, 4'hF, data, slverr, waits);
      begin
        idle(12);
        init_done[5] = 1'b1;
      end
    join
    check(!slverr && waits >= 12 && waits <= 12 + MAX_WAITS, $sformatf(
          "held write waited %0d", waits));
    expect_rd(rec_addr(5, C_PROTO, O_COUNT), 32'h0, "COUNT cleared by a held write");

    // An unmapped offset of an initializing slice fails at once
    apb(1'b0, slice_addr(6, 8'hB0), 32'h0, 4'h0, data, slverr, waits);
    check(slverr && waits == 0, "unmapped offset of an initializing slice");

    init_done = 8'h7F;
    expect_rd(A_INIT_STATUS, 32'h07F, "INIT_STATUS with seven slices");
    init_done = 8'hFF;
    expect_rd(A_INIT_STATUS, 32'h1FF, "INIT_STATUS with all slices");
    expect_rd(slice_addr(7, O_SLICE_STATUS), 32'h1, "SLICE_STATUS of slice 7");
  endtask

  task automatic test_first_cycle;
    logic [31:0] data;

    // pready stays low through reset while a transfer is offered
    rst_n   = 1'b0;
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = A_CTRL;
    @(negedge clk);
    penable = 1'b1;
    repeat (4) begin
      #(HALF - 1);
      check(!pready, "pready during reset");
      @(negedge clk);
    end
    psel    = 1'b0;
    penable = 1'b0;
    @(negedge clk);

    // Setup in the last reset cycle, access in the first cycle after it
    psel   = 1'b1;
    pwrite = 1'b1;
    paddr  = A_MEM_RETRY;
    pwdata = 32'h9;
    pstrb  = 4'hF;
    @(negedge clk);
    rst_n   = 1'b1;
    penable = 1'b1;
    #(HALF - 1);
    check(pready && !pslverr, "write in the first cycle after reset not accepted");
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
    init_done = '1;
    expect_rd(A_MEM_RETRY, 32'h9, "MEM_RETRY written in the first cycle");

    // A read whose setup phase is the first cycle after reset
    rst_n = 1'b0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    expect_rd(A_MEM_RETRY, 32'h1, "MEM_RETRY read right after reset");
    expect_rd(A_TIMEOUT, 32'h100, "TIMEOUT read right after reset");
  endtask

  task automatic test_irq;
    logic [31:0] data;

    // Each class sets its raw bit, the status follows the enables
    for (int i = 0; i < SOURCES; i++) begin
      int c = sources[i].class_code;
      int s = i % SLICES;
      wr(A_IRQ_STATUS, 32'h3FF);
      expect_rd(A_IRQ_RAW, 32'h0, "IRQ_RAW after clearing");
      check(!irq_error && !irq_timeout, "interrupt after clearing");
      pulse_and_settle(s, 1 << i);
      expect_rd(A_IRQ_RAW, 32'h1 << c, {"IRQ_RAW after ", sources[i].name});
      expect_rd(A_IRQ_STATUS, (32'h1 << c) & IRQ_ENABLE_RESET, {"IRQ_STATUS after ", sources[i].name
                });
      check(irq_error == (c != C_TIMEOUT && IRQ_ENABLE_RESET[c]), {
            "irq_error after ", sources[i].name});
      check(irq_timeout == (c == C_TIMEOUT), {"irq_timeout after ", sources[i].name});
    end

    // Enabling a raw bit raises the interrupt, disabling drops it
    wr(A_IRQ_STATUS, 32'h3FF);
    pulse_and_settle(2, 1 << S_SF_CORR);
    check(!irq_error, "corrected error raised irq_error with its enable clear");
    wr(A_IRQ_ENABLE, 32'h3EB);
    check(irq_error, "irq_error after enabling SF_CORR");
    expect_rd(A_IRQ_STATUS, 32'h001, "IRQ_STATUS after enabling SF_CORR");
    wr(A_IRQ_ENABLE, 32'h3EA);
    check(!irq_error, "irq_error after disabling SF_CORR");
    expect_rd(A_IRQ_RAW, 32'h001, "IRQ_RAW kept with its enable clear");

    // A one clears the raw bit even when its enable is clear
    wr(A_IRQ_STATUS, 32'h001);
    expect_rd(A_IRQ_RAW, 32'h0, "IRQ_RAW cleared through IRQ_STATUS");

    // Only the written bits and bytes are cleared
    pulse_and_settle(
        4, (1 << S_SF_UNCORR) | (1 << S_VICTIM_WRITE) | (1 << S_TIMEOUT) | (1 << S_INGRESS_PROTO));
    expect_rd(A_IRQ_RAW, 32'h342, "IRQ_RAW with four classes");
    check(irq_error && irq_timeout, "both interrupts");
    wr(A_IRQ_STATUS, 32'h0000_0302, 4'h1);
    expect_rd(A_IRQ_RAW, 32'h340, "IRQ_RAW after a byte 0 clear");
    wr(A_IRQ_STATUS, 32'h0000_0200, 4'h2);
    expect_rd(A_IRQ_RAW, 32'h140, "IRQ_RAW after a byte 1 clear");
    check(irq_error && !irq_timeout, "irq_timeout after its clear");
    wr(A_IRQ_STATUS, 32'h0000_0140);
    check(!irq_error && !irq_timeout, "interrupts after the last clear");

    // An event in the cycle of its clear keeps the bit set
    fork
      wr(A_IRQ_STATUS, 32'h3FF);
      begin
        pulse_now(1, 1 << S_TIMEOUT);
      end
      begin
        @(posedge clk iff u_regs.write_irq_status);
        check(u_regs.event_any[C_TIMEOUT], "event and clear not in the same cycle");
      end
    join
    idle(1);
    expect_rd(A_IRQ_RAW, 32'h200, "IRQ_RAW after an event during its clear");
    check(irq_timeout, "irq_timeout after an event during its clear");
  endtask

  task automatic test_records;
    logic [31:0] info;
    logic [31:0] expected;

    // First record of every source, then an overflow that keeps it
    for (int i = 0; i < SOURCES; i++) begin
      int                    c = sources[i].class_code;
      int                    s = (i * 3) % SLICES;
      logic [     SET_W-1:0] set = SET_W'($urandom);
      logic [`CVH_TRK_W-1:0] trk = `CVH_TRK_W'($urandom);
      logic [          41:0] la = (i == S_SF_CORR || i == S_SF_UNCORR) ? 42'(set) << 3 : 42'h0;

      wr(rec_addr(s, c, O_REC_INFO), 32'h1);
      pulse_and_settle(s, 1 << i, set, trk);
      expected = 32'h1 | (32'(sources[i].unit) << 2);
      if (i == S_TIMEOUT) expected |= (32'(trk) << 14) | (32'h1 << 27);
      expect_rd(rec_addr(s, c, O_REC_INFO), expected, {"REC_INFO of ", sources[i].name});
      expect_rd(rec_addr(s, c, O_REC_ADDR_LO), la[31:0], {"REC_ADDR_LO of ", sources[i].name});
      expect_rd(rec_addr(s, c, O_REC_ADDR_HI), 32'(la[41:32]), {"REC_ADDR_HI of ", sources[i].name
                });

      // Other slices keep nothing of it
      expect_rd(rec_addr((s + 1) % SLICES, c, O_REC_INFO), 32'h0, "REC_INFO of another slice");

      pulse_and_settle(s, 1 << i, ~set, ~trk);
      expect_rd(rec_addr(s, c, O_REC_INFO), expected | 32'h2, {
                "REC_INFO after a second ", sources[i].name});
      expect_rd(rec_addr(s, c, O_REC_ADDR_LO), la[31:0], {"REC_ADDR_LO kept for ", sources[i].name
                });

      // A zero, or a one outside the strobes, keeps the record
      wr(rec_addr(s, c, O_REC_INFO), 32'h0);
      wr(rec_addr(s, c, O_REC_INFO), 32'hFFFF_FFFF, 4'hE);
      expect_rd(rec_addr(s, c, O_REC_INFO), expected | 32'h2, "REC_INFO after writes of zero");

      // A one clears the whole record
      wr(rec_addr(s, c, O_REC_INFO), 32'h1, 4'h1);
      expect_rd(rec_addr(s, c, O_REC_INFO), 32'h0, "REC_INFO after W1C");
      expect_rd(rec_addr(s, c, O_REC_ADDR_LO), 32'h0, "REC_ADDR_LO after W1C");
      expect_rd(rec_addr(s, c, O_REC_ADDR_HI), 32'h0, "REC_ADDR_HI after W1C");

      // The next error is recorded afresh
      pulse_and_settle(s, 1 << i, set, trk);
      expect_rd(rec_addr(s, c, O_REC_INFO), expected, {"REC_INFO again for ", sources[i].name});
      wr(rec_addr(s, c, O_REC_INFO), 32'h1);
    end

    // The top set bit of a snoop-filter record lands in LA
    pulse_and_settle(6, 1 << S_SF_UNCORR, {SET_W{1'b1}});
    expect_rd(rec_addr(6, C_SF_UNCORR, O_REC_ADDR_LO), 32'(SF_SETS - 1) << 3,
              "REC_ADDR_LO of the last set");

    // Two errors of one class in one cycle: one record, overflow set
    pulse_and_settle(2, (1 << S_LB_CORR) | (1 << S_VD_CORR));
    rd(rec_addr(2, C_DB_CORR, O_REC_INFO), info);
    check(info[1:0] == 2'b11, $sformatf("REC_INFO %h after two errors in one cycle", info));
    check(info[5:2] == U_LINE_BUFFER || info[5:2] == U_VICTIM_DATA, $sformatf(
          "UNIT %0d after two data buffer errors", info[5:2]));

    // An error in the cycle of the clear becomes the new first error
    pulse_and_settle(3, 1 << S_TIMEOUT, '0, 6'h11);
    fork
      wr(rec_addr(3, C_TIMEOUT, O_REC_INFO), 32'h1);
      begin
        pulse_now(3, 1 << S_TIMEOUT, '0, 6'h22);
      end
      begin
        @(posedge clk iff g_err[3].u_err.win_valid);
        check(g_err[3].u_err.src_valid_reg != 0, "error and clear not in the same cycle");
      end
    join
    idle(1);
    expect_rd(rec_addr(3, C_TIMEOUT, O_REC_INFO),
              32'h1 | (U_TRACKER << 2) | (32'h22 << 14) | (32'h1 << 27),
              "REC_INFO after an error during its clear");
  endtask

  // A report as a unit builds it
  function automatic logic [`CVH_ERR_REP_W-1:0] full_report(
      input int class_code, input int count, input int unit, input logic [7:0] syndrome,
      input logic htid_valid, input logic [`CVH_HTID_W-1:0] htid, input logic [3:0] way, input logic beat,
      input logic [41:0] la);
    return {la, beat, way, htid_valid, htid, syndrome, 4'(unit), 4'(count), 4'(class_code), 1'b1};
  endfunction

  // REC_INFO as the specification lays it out
  function automatic logic [31:0] info_of(input bit overflow, input int unit,
                                          input logic [7:0] syndrome, input logic htid_valid,
                                          input logic [`CVH_HTID_W-1:0] htid, input logic [3:0] way,
                                          input logic beat);
    return 32'h1 | (32'(overflow) << 1) | (32'(unit) << 2) | (32'(syndrome) << 6) |
           (32'(htid) << 14) | (32'(way) << 22) | (32'(beat) << 26) | (32'(htid_valid) << 27);
  endfunction

  task automatic drive_direct(input int slice, input logic [`CVH_ERR_REP_W-1:0] slot_reports[`CVH_ERR_SLOTS]);
    logic [`CVH_ERR_SLOTS*`CVH_ERR_REP_W-1:0] packed_reports;
    foreach (slot_reports[d]) packed_reports[d*`CVH_ERR_REP_W+:`CVH_ERR_REP_W] = slot_reports[d];
    direct[slice] = packed_reports;
    @(negedge clk);
    direct[slice] = '0;
    idle(2);
  endtask

  // The slots that may carry each class, from the slot table of the
  // microarchitecture (section Error reports)
  function automatic int class_slot(int c, int pick);
    int choices[$];
    case (c)
      0:       choices = '{`CVH_ERR_SLOT_SF_CORR, `CVH_ERR_SLOT_SCR_CORR};
      1:       choices = '{`CVH_ERR_SLOT_SF_UNCORR, `CVH_ERR_SLOT_SCR_UNCORR};
      2:       choices = '{`CVH_ERR_SLOT_LB_CORR, `CVH_ERR_SLOT_VD_CORR};
      3:       choices = '{`CVH_ERR_SLOT_LB_UNCORR, `CVH_ERR_SLOT_VD_UNCORR};
      4:       choices = '{`CVH_ERR_SLOT_MEM_READ, `CVH_ERR_SLOT_MEM_WRITE};
      5:       choices = '{`CVH_ERR_SLOT_MEM_READ};
      6, 7:    choices = '{`CVH_ERR_SLOT_MEM_WRITE};
      8:       choices = '{`CVH_ERR_SLOT_INGRESS, `CVH_ERR_SLOT_RSP_SNOOP, `CVH_ERR_SLOT_RSP_TRK, `CVH_ERR_SLOT_DAT,
                            `CVH_ERR_SLOT_RSP_VIC};
      default: choices = '{`CVH_ERR_SLOT_TIMEOUT};
    endcase
    return choices[pick % choices.size()];
  endfunction

  // One class that each slot may carry
  function automatic int slot_class(int d);
    case (d)
      `CVH_ERR_SLOT_SF_CORR, `CVH_ERR_SLOT_SCR_CORR:     return 0;
      `CVH_ERR_SLOT_SF_UNCORR, `CVH_ERR_SLOT_SCR_UNCORR: return 1;
      `CVH_ERR_SLOT_LB_CORR, `CVH_ERR_SLOT_VD_CORR:      return 2;
      `CVH_ERR_SLOT_LB_UNCORR, `CVH_ERR_SLOT_VD_UNCORR:  return 3;
      `CVH_ERR_SLOT_MEM_READ:                            return 5;
      `CVH_ERR_SLOT_MEM_WRITE:                           return 6;
      `CVH_ERR_SLOT_TIMEOUT:                             return 9;
      default:                                           return 8;
    endcase
  endfunction

  task automatic test_details;
    logic [`CVH_ERR_REP_W-1:0] slots[`CVH_ERR_SLOTS];
    logic [41:0] la_a;
    logic [41:0] la_b;
    logic [7:0] syn_a;
    logic [7:0] syn_b;
    logic [31:0] count;

    // Every field of a single report reaches the record
    for (int c = 0; c < CLASSES; c++) begin
      int s = c % SLICES;
      int slot = class_slot(c, $urandom_range(0, 3));
      logic [`CVH_HTID_W-1:0] htid = 8'($urandom);
      logic [3:0] way = 4'($urandom_range(0, 11));
      logic beat = 1'($urandom);
      la_a  = {10'($urandom), 32'($urandom)};
      syn_a = 8'($urandom);
      foreach (slots[d]) slots[d] = '0;
      slots[slot] = full_report(c, 1, (c * 7) % 10, syn_a, 1'b1, htid, way, beat, la_a);
      drive_direct(s, slots);
      expect_rd(rec_addr(s, c, O_REC_INFO), info_of(0, (c * 7) % 10, syn_a, 1'b1, htid, way, beat),
                $sformatf("REC_INFO of class %0d from slot %0d", c, slot));
      expect_rd(rec_addr(s, c, O_REC_ADDR_LO), la_a[31:0], $sformatf("REC_ADDR_LO of class %0d", c));
      expect_rd(rec_addr(s, c, O_REC_ADDR_HI), 32'(la_a[41:32]), $sformatf("REC_ADDR_HI of class %0d", c));
      expect_rd(rec_addr(s, c, O_COUNT), 32'd1, $sformatf("COUNT of class %0d", c));
    end

    // Two slots of one class in one cycle: the lower slot is the record, both count
    la_a  = 42'h155_5555_5555;
    la_b  = 42'h2AA_AAAA_AAAA;
    syn_a = 8'h3C;
    syn_b = 8'hC3;
    foreach (slots[d]) slots[d] = '0;
    slots[`CVH_ERR_SLOT_VD_UNCORR] = full_report(C_DB_UNCORR, 1, U_VICTIM_DATA, syn_b, 1'b1, 8'h45, 4'd3, 1'b1, la_b);
    slots[`CVH_ERR_SLOT_LB_UNCORR] = full_report(C_DB_UNCORR, 1, U_LINE_BUFFER, syn_a, 1'b1, 8'h12, 4'd1, 1'b0, la_a);
    drive_direct(5, slots);
    expect_rd(rec_addr(5, C_DB_UNCORR, O_REC_INFO), info_of(1, U_LINE_BUFFER, syn_a, 1'b1, 8'h12, 4'd1, 1'b0),
              "REC_INFO of two uncorrectable rows in one cycle");
    expect_rd(rec_addr(5, C_DB_UNCORR, O_REC_ADDR_LO), la_a[31:0], "REC_ADDR_LO of the lower slot");
    expect_rd(rec_addr(5, C_DB_UNCORR, O_COUNT), 32'd2, "COUNT of two rows in one cycle");

    // A report carrying several errors counts each and sets OVERFLOW
    wr(rec_addr(6, C_PROTO, O_REC_INFO), 32'h1);
    wr(rec_addr(6, C_PROTO, O_COUNT), 32'h0);
    foreach (slots[d]) slots[d] = '0;
    slots[`CVH_ERR_SLOT_RSP_SNOOP] = full_report(C_PROTO, 2, U_RSP_INTAKE, 8'd3, 1'b0, 8'd0, 4'd0, 1'b0, 42'd0);
    slots[`CVH_ERR_SLOT_DAT] = full_report(C_PROTO, 3, U_DAT_INTAKE, 8'd6, 1'b1, 8'h41, 4'd0, 1'b0, 42'd0);
    drive_direct(6, slots);
    expect_rd(rec_addr(6, C_PROTO, O_REC_INFO), info_of(1, U_RSP_INTAKE, 8'd3, 1'b0, 8'd0, 4'd0, 1'b0),
              "REC_INFO of protocol errors from two units");
    expect_rd(rec_addr(6, C_PROTO, O_COUNT), 32'd5, "COUNT of protocol errors from two units");

    // One report with a count above one on an empty record
    wr(rec_addr(7, C_PROTO, O_REC_INFO), 32'h1);
    foreach (slots[d]) slots[d] = '0;
    slots[`CVH_ERR_SLOT_DAT] = full_report(C_PROTO, 2, U_DAT_INTAKE, 8'd6, 1'b1, 7'h41, 4'd0, 1'b0, 42'd0);
    drive_direct(7, slots);
    expect_rd(rec_addr(7, C_PROTO, O_REC_INFO), info_of(1, U_DAT_INTAKE, 8'd6, 1'b1, 7'h41, 4'd0, 1'b0),
              "REC_INFO of a report of two errors");

    // Every slot at once, each in its own class where it can
    for (int s = 0; s < SLICES; s++) begin
      for (int c = 0; c < CLASSES; c++) begin
        wr(rec_addr(s, c, O_REC_INFO), 32'h1);
        wr(rec_addr(s, c, O_COUNT), 32'h0);
      end
    end
    foreach (slots[d]) slots[d] = full_report(slot_class(d), 1 + d % 4, d % 10, 8'(d), 1'b1, 8'(d), 4'(d % 12), 1'(d), 42'(d) << 20);
    drive_direct(3, slots);
    for (int c = 0; c < CLASSES; c++) begin
      int first = -1;
      int total = 0;
      for (int d = `CVH_ERR_SLOTS - 1; d >= 0; d--) begin
        if (slot_class(d) == c) begin
          total += 1 + d % 4;
          first = d;
        end
      end
      if (first >= 0) begin
        expect_rd(rec_addr(3, c, O_REC_INFO),
                  info_of(total > 1, first % 10, 8'(first), 1'b1, 7'(first), 4'(first % 12), 1'(first)),
                  $sformatf("REC_INFO of class %0d with every slot", c));
        expect_rd(rec_addr(3, c, O_REC_ADDR_LO), 32'(first) << 20, $sformatf("REC_ADDR_LO of class %0d", c));
      end
      expect_rd(rec_addr(3, c, O_COUNT), 32'(total), $sformatf("COUNT of class %0d with every slot", c));
    end

    // Counts across cycles add up (class 0 comes from slots 0 and 2)
    rd(rec_addr(3, 0, O_COUNT), count);
    repeat (5) drive_direct(3, slots);
    expect_rd(rec_addr(3, 0, O_COUNT), count + 5 * (1 + 0 % 4 + 1 + 2 % 4), "COUNT after five cycles");
  endtask

  task automatic test_counters;
    logic [31:0] expected[SLICES][CLASSES];
    logic [SOURCES-1:0] mask;

    foreach (expected[s, c]) expected[s][c] = 32'h0;

    // Single errors, then every source at once for several cycles
    for (int i = 0; i < SOURCES; i++) begin
      pulse_and_settle(i % SLICES, 1 << i);
      expected[i%SLICES][sources[i].class_code]++;
    end
    for (int cycle = 0; cycle < 3; cycle++) begin
      pulse[1] = '1;
      pulse[6] = 12'h3C0;
      idle(1);
    end
    pulse[1] = '0;
    pulse[6] = '0;
    idle(2);
    foreach (sources[i]) expected[1][sources[i].class_code] += 3;
    expected[6][C_PROTO] += 12;
    for (int s = 0; s < SLICES; s++) begin
      for (int c = 0; c < CLASSES; c++) begin
        expect_rd(rec_addr(s, c, O_COUNT), expected[s][c], $sformatf(
                  "COUNT of slice %0d class %0d", s, c));
      end
    end
    check(expected[1][C_PROTO] == 13 && expected[1][C_DB_CORR] == 6, "expected counts");

    // Random simultaneous pulses on one slice
    repeat (40) begin
      mask = SOURCES'($urandom);
      pulse_now(4, mask);
      foreach (sources[i]) if (mask[i]) expected[4][sources[i].class_code]++;
    end
    idle(2);
    for (int c = 0; c < CLASSES; c++) begin
      expect_rd(rec_addr(4, c, O_COUNT), expected[4][c], $sformatf("COUNT of class %0d", c));
    end

    // Any write with a strobe clears, a write without strobes does not
    wr(rec_addr(1, C_PROTO, O_COUNT), 32'h0, 4'h0);
    expect_rd(rec_addr(1, C_PROTO, O_COUNT), 32'd13, "COUNT after a write without strobes");
    wr(rec_addr(1, C_PROTO, O_COUNT), 32'h1234_5678, 4'h8);
    expect_rd(rec_addr(1, C_PROTO, O_COUNT), 32'd0, "COUNT after WC");
    expect_rd(rec_addr(1, C_DB_CORR, O_COUNT), 32'd6, "COUNT of another class after WC");

    // Errors in the cycle of the clear are counted after it
    fork
      wr(rec_addr(1, C_DB_CORR, O_COUNT), 32'h0);
      begin
        pulse_now(1, (1 << S_LB_CORR) | (1 << S_VD_CORR));
      end
      begin
        @(posedge clk iff g_err[1].u_err.win_valid);
        check(g_err[1].u_err.src_valid_reg != 0, "errors and clear not in the same cycle");
      end
    join
    idle(1);
    expect_rd(rec_addr(1, C_DB_CORR, O_COUNT), 32'd2, "COUNT after errors during its clear");

    // Saturation
    @(negedge clk);
    g_err[2].u_err.g_class[8].count_reg = 32'hFFFF_FFFD;
    expect_rd(rec_addr(2, C_PROTO, O_COUNT), 32'hFFFF_FFFD, "COUNT preset");
    pulse_and_settle(2, 12'h3C0);
    expect_rd(rec_addr(2, C_PROTO, O_COUNT), 32'hFFFF_FFFF, "COUNT saturated");
    pulse_and_settle(2, 12'h040);
    expect_rd(rec_addr(2, C_PROTO, O_COUNT), 32'hFFFF_FFFF, "COUNT held at saturation");
    wr(rec_addr(2, C_PROTO, O_COUNT), 32'h0);
    expect_rd(rec_addr(2, C_PROTO, O_COUNT), 32'h0, "COUNT cleared after saturation");
  endtask

  task automatic test_reset_traffic;
    logic [31:0] data;
    bit          slverr;
    int          waits;

    // Dirty every kind of register
    foreach (rw_regs[i]) wr(rw_regs[i].addr, ~rw_regs[i].reset);
    for (int s = 0; s < SLICES; s++) pulse_now(s, '1, SET_W'($urandom), `CVH_TRK_W'($urandom));
    idle(2);
    check(irq_error || irq_timeout, "no interrupt before reset");

    // Reset in the middle of a window read, with errors still arriving
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = rec_addr(2, C_PROTO, O_COUNT);
    @(negedge clk);
    penable  = 1'b1;
    pulse[3] = '1;
    rst_n    = 1'b0;
    repeat (3) begin
      #(HALF - 1);
      check(!pready, "pready during reset");
      @(negedge clk);
    end
    psel     = 1'b0;
    penable  = 1'b0;
    pulse[3] = '0;
    rst_n    = 1'b1;
    @(negedge clk);

    check_reset_values();

    // A window access works normally afterwards
    apb(1'b0, rec_addr(2, C_PROTO, O_COUNT), 32'h0, 4'h0, data, slverr, waits);
    check(!slverr && data == 32'h0 && waits <= MAX_WAITS, "window read after reset");
  endtask

  // Random traffic against a model of the registers
  task automatic test_random;
    logic [31:0] model_rw   [     8];
    logic [31:0] model_count[SLICES] [CLASSES];
    logic [ 9:0] model_raw;
    logic [31:0] data;
    logic [31:0] mask;
    logic [31:0] value;
    logic [ 3:0] strb;
    int          slice;
    int          class_code;
    int          pick;

    foreach (rw_regs[i]) model_rw[i] = rw_regs[i].reset;
    foreach (model_count[s, c]) model_count[s][c] = 32'h0;
    model_raw = '0;

    repeat (1500) begin
      pick = $urandom_range(0, 10);
      case (pick)
        0, 1: begin
          int i = $urandom_range(0, 7);
          value = $urandom;
          strb  = 4'($urandom);
          mask  = {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
          wr(rw_regs[i].addr, value, strb);
          model_rw[i] = ((model_rw[i] & ~mask) | (value & mask)) & rw_regs[i].writable;
        end
        2: begin
          int i = $urandom_range(0, 7);
          expect_rd(rw_regs[i].addr, model_rw[i], {"random ", rw_regs[i].name});
        end
        3, 4: begin
          logic [SOURCES-1:0] bits = SOURCES'($urandom) & SOURCES'($urandom);
          slice = $urandom_range(0, SLICES - 1);
          pulse_now(slice, bits);
          foreach (sources[i]) begin
            if (bits[i]) begin
              model_count[slice][sources[i].class_code]++;
              model_raw[sources[i].class_code] = 1'b1;
            end
          end
        end
        5, 6: begin
          slice      = $urandom_range(0, SLICES - 1);
          class_code = $urandom_range(0, CLASSES - 1);
          idle(1);
          expect_rd(rec_addr(slice, class_code, O_COUNT), model_count[slice][class_code],
                    "random COUNT");
        end
        7: begin
          slice      = $urandom_range(0, SLICES - 1);
          class_code = $urandom_range(0, CLASSES - 1);
          wr(rec_addr(slice, class_code, O_COUNT), $urandom, 4'hF);
          model_count[slice][class_code] = 32'h0;
        end
        8: begin
          value = 32'($urandom) & 32'h3FF;
          wr(A_IRQ_STATUS, value);
          model_raw &= ~value[9:0];
        end
        9: begin
          wr(A_ID_PAIR[$urandom_range(0, 1)], $urandom, 4'($urandom));
          expect_rd(A_ID, ID_VALUE, "random ID");
          expect_rd(A_ID_SIZES, id_sizes_value(), "random ID_SIZES");
        end
        default: begin
          idle(1);
          expect_rd(A_IRQ_RAW, 32'(model_raw), "random IRQ_RAW");
          check(irq_error == |(model_raw & model_rw[7][9:0] & 10'h1FF), "random irq_error");
          check(irq_timeout == (model_raw[9] && model_rw[7][9]), "random irq_timeout");
        end
      endcase
    end
  endtask

  // ==========================================================================
  // Runner
  // ==========================================================================

  task automatic run(input string name);
    bit known = 1'b1;
    test_name = name;
    errors    = 0;
    apply_reset(name != "init_hold");
    case (name)
      "reset_values":  test_reset_values();
      "access_types":  test_access_types();
      "slverr":        test_slverr();
      "id":            test_id();
      "wait_states":   test_wait_states();
      "init_hold":     test_init_hold();
      "first_cycle":   test_first_cycle();
      "irq":           test_irq();
      "records":       test_records();
      "counters":      test_counters();
      "reset_traffic": test_reset_traffic();
      "random":        test_random();
      "details":       test_details();
      default: begin
        known = 1'b0;
        check(0, "unknown test");
      end
    endcase
    idle(2);
    if (errors == 0 && known) begin
      $display("PASS %s seed=%0d", name, seed);
      passed++;
    end else begin
      $display("FAIL %s seed=%0d (%0d errors)", name, seed, errors);
      failed++;
    end
  endtask

  initial begin
    string only;
    string tests[$] = '{
        "reset_values",
        "access_types",
        "slverr",
        "id",
        "wait_states",
        "init_hold",
        "first_cycle",
        "irq",
        "records",
        "counters",
        "reset_traffic",
        "random",
        "details"
    };

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    passed = 0;
    failed = 0;
    rst_n  = 1'b0;

    if ($value$plusargs("test=%s", only)) begin
      run(only);
    end else begin
      foreach (tests[i]) run(tests[i]);
    end

    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
