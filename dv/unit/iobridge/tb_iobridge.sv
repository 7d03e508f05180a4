// ============================================================================
// tb_iobridge.sv
// Unit testbench of the I/O-coherent bridge
// ============================================================================
`include "cvh_defs.vh"

module tb_iobridge;

  localparam SLICES = `CVH_SLICES;
  localparam TAGS = 64;
  localparam LA_W = `CVH_LA_W;
  localparam TAG_W = `CVH_IO_TAG_W;
  localparam ID_W = `CVH_IO_ID_W;
  localparam DATA_W = `CVH_DATA_W;
  localparam LINE_W = `CVH_LINE_W;
  localparam LSTRB_W = `CVH_LINE_STRB_W;
  localparam BUS_BYTES = 32;

  localparam [1:0] FIXED = 2'b00;
  localparam [1:0] INCR = 2'b01;
  localparam [1:0] WRAP = 2'b10;
  localparam [1:0] OKAY = 2'b00;
  localparam [1:0] SLVERR = 2'b10;

  // ==========================================================================
  // Design under test
  // ==========================================================================
  logic                         clk = 1'b0;
  logic                         rst_n;
  logic                         init_done_all;
  logic                         s_axi_awvalid;
  wire                          s_axi_awready;
  logic [             ID_W-1:0] s_axi_awid;
  logic [        `CVH_PA_W-1:0] s_axi_awaddr;
  logic [                  7:0] s_axi_awlen;
  logic [                  2:0] s_axi_awsize;
  logic [                  1:0] s_axi_awburst;
  logic                         s_axi_awlock;
  logic                         s_axi_wvalid;
  wire                          s_axi_wready;
  logic [           DATA_W-1:0] s_axi_wdata;
  logic [        BUS_BYTES-1:0] s_axi_wstrb;
  logic                         s_axi_wlast;
  wire                          s_axi_bvalid;
  logic                         s_axi_bready;
  wire  [             ID_W-1:0] s_axi_bid;
  wire  [                  1:0] s_axi_bresp;
  logic                         s_axi_arvalid;
  wire                          s_axi_arready;
  logic [             ID_W-1:0] s_axi_arid;
  logic [        `CVH_PA_W-1:0] s_axi_araddr;
  logic [                  7:0] s_axi_arlen;
  logic [                  2:0] s_axi_arsize;
  logic [                  1:0] s_axi_arburst;
  logic                         s_axi_arlock;
  wire                          s_axi_rvalid;
  logic                         s_axi_rready;
  wire  [             ID_W-1:0] s_axi_rid;
  wire  [           DATA_W-1:0] s_axi_rdata;
  wire  [                  1:0] s_axi_rresp;
  wire                          s_axi_rlast;
  wire  [           SLICES-1:0] io_req_valid;
  logic [           SLICES-1:0] io_req_ready;
  wire  [           SLICES-1:0] io_req_write;
  wire  [      SLICES*LA_W-1:0] io_req_la;
  wire  [     SLICES*TAG_W-1:0] io_req_tag;
  wire  [   SLICES*LSTRB_W-1:0] io_req_strb;
  wire  [    SLICES*LINE_W-1:0] io_req_data;
  logic [           SLICES-1:0] io_cpl_valid;
  wire  [           SLICES-1:0] io_cpl_ready;
  logic [     SLICES*TAG_W-1:0] io_cpl_tag;
  logic [           SLICES-1:0] io_cpl_write;
  logic [           SLICES-1:0] io_cpl_beat;
  logic [    SLICES*DATA_W-1:0] io_cpl_data;
  logic [           SLICES-1:0] io_cpl_poison;

  always #5 clk = ~clk;

  cvh_iobridge dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .init_done_all(init_done_all),
      .s_axi_awvalid(s_axi_awvalid),
      .s_axi_awready(s_axi_awready),
      .s_axi_awid   (s_axi_awid),
      .s_axi_awaddr (s_axi_awaddr),
      .s_axi_awlen  (s_axi_awlen),
      .s_axi_awsize (s_axi_awsize),
      .s_axi_awburst(s_axi_awburst),
      .s_axi_awlock (s_axi_awlock),
      .s_axi_awcache(4'b0011),
      .s_axi_awprot (3'b000),
      .s_axi_wvalid (s_axi_wvalid),
      .s_axi_wready (s_axi_wready),
      .s_axi_wdata  (s_axi_wdata),
      .s_axi_wstrb  (s_axi_wstrb),
      .s_axi_wlast  (s_axi_wlast),
      .s_axi_bvalid (s_axi_bvalid),
      .s_axi_bready (s_axi_bready),
      .s_axi_bid    (s_axi_bid),
      .s_axi_bresp  (s_axi_bresp),
      .s_axi_arvalid(s_axi_arvalid),
      .s_axi_arready(s_axi_arready),
      .s_axi_arid   (s_axi_arid),
      .s_axi_araddr (s_axi_araddr),
      .s_axi_arlen  (s_axi_arlen),
      .s_axi_arsize (s_axi_arsize),
      .s_axi_arburst(s_axi_arburst),
      .s_axi_arlock (s_axi_arlock),
      .s_axi_arcache(4'b0011),
      .s_axi_arprot (3'b000),
      .s_axi_rvalid (s_axi_rvalid),
      .s_axi_rready (s_axi_rready),
      .s_axi_rid    (s_axi_rid),
      .s_axi_rdata  (s_axi_rdata),
      .s_axi_rresp  (s_axi_rresp),
      .s_axi_rlast  (s_axi_rlast),
      .io_req_valid (io_req_valid),
      .io_req_ready (io_req_ready),
      .io_req_write (io_req_write),
      .io_req_la    (io_req_la),
      .io_req_tag   (io_req_tag),
      .io_req_strb  (io_req_strb),
      .io_req_data  (io_req_data),
      .io_cpl_valid (io_cpl_valid),
      .io_cpl_ready (io_cpl_ready),
      .io_cpl_tag   (io_cpl_tag),
      .io_cpl_write (io_cpl_write),
      .io_cpl_beat  (io_cpl_beat),
      .io_cpl_data  (io_cpl_data),
      .io_cpl_poison(io_cpl_poison)
  );

  // ==========================================================================
  // Random numbers (xorshift, fixed by the seed)
  // ==========================================================================
  longint unsigned rng_state;

  function automatic int unsigned rnd();
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 7);
    rng_state = rng_state ^ (rng_state << 17);
    return rng_state[47:16];
  endfunction

  function automatic int range(int lo, int hi);
    return lo + int'(rnd() % (hi - lo + 1));
  endfunction

  function automatic bit chance(int percent);
    return int'(rnd() % 100) < percent;
  endfunction

  // ==========================================================================
  // Reference from the specification
  // ==========================================================================
  longint unsigned salt;

  // Owning slice: LA[2:0] XOR the fold of LA[41:3]
  function automatic int slice_of(longint unsigned la);
    int s = int'(la & 7);
    for (int g = 0; g < 13; g++) s ^= int'((la >> (3 * g + 3)) & 7);
    return s;
  endfunction

  function automatic longint unsigned mix(longint unsigned x);
    x = x ^ (x >> 31);
    x = x * 64'h7fb5d329728ea185;
    x = x ^ (x >> 27);
    x = x * 64'h81dadef4bc2dd44d;
    return x ^ (x >> 33);
  endfunction

  // Contents the slice models return for a half line
  function automatic logic [DATA_W-1:0] line_half(longint unsigned la, int half);
    logic [DATA_W-1:0] d;
    for (int w = 0; w < 4; w++) d[64*w+:64] = mix((la << 3) ^ (half << 2) ^ w ^ salt);
    return d;
  endfunction

  int poison_pct;
  function automatic bit half_poison(longint unsigned la, int half);
    return int'(mix(la ^ (longint'(half) << 60) ^ ~salt) % 100) < poison_pct;
  endfunction

  // Beat address N of a burst (AMBA AXI, burst address equations)
  function automatic longint unsigned beat_addr(longint unsigned start, int size, int len, int burst,
                                                int n);
    longint unsigned nbytes = 64'd1 << size;
    longint unsigned aligned = (start / nbytes) * nbytes;
    longint unsigned dtsize = nbytes * longint'(len + 1);
    longint unsigned lower = (start / dtsize) * dtsize;
    if (n == 0) return start;
    if (burst == WRAP) return lower + ((aligned - lower + longint'(n) * nbytes) % dtsize);
    return aligned + longint'(n) * nbytes;
  endfunction

  // Byte lanes of beat N
  function automatic void beat_lanes(longint unsigned start, int size, int n, longint unsigned addr,
                                     output int lo, output int hi);
    longint unsigned nbytes = 64'd1 << size;
    longint unsigned aligned = (start / nbytes) * nbytes;
    if (n == 0) begin
      lo = int'(start % BUS_BYTES);
      hi = int'((aligned + nbytes - 1) - (start / BUS_BYTES) * BUS_BYTES);
    end else begin
      lo = int'(addr % BUS_BYTES);
      hi = lo + int'(nbytes) - 1;
    end
  endfunction

  // ==========================================================================
  // Bursts and line operations
  // ==========================================================================
  class WOp;
    longint unsigned la;
    logic [LSTRB_W-1:0] strb;
    logic [LINE_W-1:0] data;
    bit seen;
    bit done;
  endclass

  class Burst;
    bit write;
    int id;
    int num;
    longint unsigned addr;
    int len;
    int size;
    int burst;
    bit err;
    logic [DATA_W-1:0] wdata[$];
    logic [BUS_BYTES-1:0] wstrb[$];
    WOp ops[$];
    int ops_seen;
    int ops_done;
    int beats_out;
  endclass

  class SliceOp;
    int tag;
    bit write;
    longint unsigned la;
    longint due;
    Burst owner;
    WOp op;
  endclass

  // Knobs
  string test_name;
  int seed;
  int n_bursts;
  int write_pct;
  int ids;
  int fixed_pct;
  int wrap_pct;
  int narrow_pct;
  int long_pct;
  int sparse_pct;
  int stray_pct;
  int pages;
  int bp_aw;
  int bp_w;
  int bp_b;
  int bp_ar;
  int bp_r;
  int bp_req;
  int gap_cpl;
  int delay_min;
  int delay_max;
  int resets;
  int init_wait;
  int limit;
  bit rate_mode;
  int min_in_flight;
  longint first_op;
  longint last_op;

  // Master and scoreboards
  Burst aw_queue[$];
  Burst w_queue[$];
  Burst ar_queue[$];
  Burst wr_order[256][$];
  Burst rd_order[256][$];
  Burst live_writes[$];
  Burst r_open;
  int r_open_beat;
  int exp_rd_ops[longint unsigned];
  int w_beat;
  bit aw_holding;
  bit w_holding;
  bit ar_holding;
  int errors;
  longint cycle;
  int bursts_made;
  int bursts_closed;
  int ops_issued;
  int rd_ops_issued;
  int wr_ops_issued;
  int max_in_flight;

  // Slice models
  SliceOp slice_pending[SLICES][$];
  SliceOp slice_sending[SLICES];
  int slice_beat[SLICES];
  int beat_wait[SLICES];
  bit tag_in_flight[TAGS];
  int in_flight;

  function automatic void fail(string msg);
    errors++;
    if (errors <= 10) $display("ERROR cycle %0d: %s", cycle, msg);
  endfunction

  // ==========================================================================
  // Burst generation
  // ==========================================================================
  longint unsigned page_base[8];

  function automatic Burst make_burst(bit write);
    Burst b = new();
    int nbytes;
    int total;
    int strb_mode;
    b.write = write;
    b.id = range(0, ids - 1);
    b.num = bursts_made++;
    b.size = chance(narrow_pct) ? range(0, 4) : 5;
    nbytes = 1 << b.size;
    if (rate_mode) begin
      b.burst = INCR;
      b.len = 0;
      b.addr = page_base[range(0, pages - 1)] + ((rnd() % 4096) & ~64'h3F);
      // Consecutive lines go to consecutive slices
      b.addr = b.addr ^ (longint'(slice_of(b.addr >> 6) ^ (b.num % SLICES)) << 6);
    end else if (chance(fixed_pct)) begin
      b.burst = chance(80) ? FIXED : 3;
      b.len = range(0, 7);
      b.addr = page_base[range(0, pages - 1)] + (rnd() % 4096);
    end else if (chance(wrap_pct)) begin
      b.burst = WRAP;
      case (range(0, 3))
        0: b.len = 1;
        1: b.len = 3;
        2: b.len = 7;
        default: b.len = 15;
      endcase
      b.addr = page_base[range(0, pages - 1)] + ((rnd() % 4096) & ~(nbytes - 1));
    end else begin
      b.burst = INCR;
      b.len = chance(long_pct) ? range(16, 255) : range(0, 15);
      total = (b.len + 1) * nbytes;
      // INCR bursts stay inside their 4 KB page
      while (total > 4096) begin
        b.len = b.len / 2;
        total = (b.len + 1) * nbytes;
      end
      b.addr = page_base[range(0, pages - 1)] + (rnd() % (4096 - total + 1));
      if (chance(70)) b.addr = b.addr & ~(longint'(nbytes) - 1);
    end
    b.err = (b.burst == FIXED) || (b.burst == 3);
    if (!write) return b;

    // Write beats with strobes inside the beat's lanes
    strb_mode = chance(sparse_pct) ? range(1, 2) : 0;
    for (int n = 0; n <= b.len; n++) begin
      longint unsigned a = b.err ? b.addr : beat_addr(b.addr, b.size, b.len, b.burst, n);
      int lo, hi;
      logic [DATA_W-1:0] d;
      logic [BUS_BYTES-1:0] s;
      for (int w = 0; w < 8; w++) d[32*w+:32] = rnd();
      beat_lanes(b.addr, b.size, b.err ? 0 : n, a, lo, hi);
      s = '0;
      // A few stray strobes outside the beat's lanes, which must be ignored
      if (b.size < 5 && chance(stray_pct)) begin
        for (int l = 0; l < BUS_BYTES; l++) s[l] = chance(30);
      end
      for (int l = lo; l <= hi; l++) begin
        case (strb_mode)
          0: s[l] = 1'b1;
          1: s[l] = chance(50);
          default: s[l] = chance(15);
        endcase
      end
      b.wdata.push_back(d);
      b.wstrb.push_back(s);
    end

    // Expected line operations: runs of beats in one line
    if (!b.err) begin
      WOp op = null;
      longint unsigned cur_line = '1;
      for (int n = 0; n <= b.len; n++) begin
        longint unsigned a = beat_addr(b.addr, b.size, b.len, b.burst, n);
        int half = int'((a >> 5) & 1);
        int lo, hi;
        if (op == null || (a >> 6) != cur_line) begin
          if (op != null && op.strb != '0) b.ops.push_back(op);
          op = new();
          op.la = a >> 6;
          op.strb = '0;
          op.data = '0;
          cur_line = a >> 6;
        end
        beat_lanes(b.addr, b.size, n, a, lo, hi);
        for (int l = lo; l <= hi; l++) begin
          if (b.wstrb[n][l]) begin
            op.strb[32*half+l] = 1'b1;
            op.data[8*(32*half+l)+:8] = b.wdata[n][8*l+:8];
          end
        end
      end
      if (op != null && op.strb != '0) b.ops.push_back(op);
    end
    return b;
  endfunction

  function automatic void make_traffic(int count);
    for (int i = 0; i < count; i++) begin
      if (chance(write_pct)) begin
        Burst b = make_burst(1'b1);
        aw_queue.push_back(b);
        w_queue.push_back(b);
      end else begin
        ar_queue.push_back(make_burst(1'b0));
      end
    end
  endfunction

  // Forget everything in flight, as a reset does
  function automatic void clear_state();
    aw_queue.delete();
    w_queue.delete();
    ar_queue.delete();
    live_writes.delete();
    for (int i = 0; i < 256; i++) begin
      wr_order[i].delete();
      rd_order[i].delete();
    end
    exp_rd_ops.delete();
    r_open = null;
    w_beat = 0;
    for (int k = 0; k < SLICES; k++) begin
      slice_pending[k].delete();
      slice_sending[k] = null;
      beat_wait[k] = 0;
    end
    for (int t = 0; t < TAGS; t++) tag_in_flight[t] = 1'b0;
    in_flight = 0;
  endfunction

  // ==========================================================================
  // Checks at the slice models
  // ==========================================================================
  function automatic void slice_accept(int k);
    SliceOp so = new();
    logic [LINE_W-1:0] data = io_req_data[k*LINE_W+:LINE_W];
    logic [LSTRB_W-1:0] strb = io_req_strb[k*LSTRB_W+:LSTRB_W];
    so.tag = int'(io_req_tag[k*TAG_W+:TAG_W]);
    so.write = io_req_write[k];
    so.la = longint'(io_req_la[k*LA_W+:LA_W]);
    so.due = cycle + range(delay_min, delay_max);
    ops_issued++;
    if (first_op < 0) first_op = cycle;
    last_op = cycle;

    if (slice_of(so.la) != k) fail($sformatf("line %h sent to slice %0d", so.la, k));
    if (tag_in_flight[so.tag]) fail($sformatf("tag %0d reused while in flight", so.tag));
    tag_in_flight[so.tag] = 1'b1;
    in_flight++;
    if (in_flight > max_in_flight) max_in_flight = in_flight;

    if (!so.write) begin
      rd_ops_issued++;
      if (!exp_rd_ops.exists(so.la) || exp_rd_ops[so.la] == 0) begin
        fail($sformatf("unexpected read of line %h", so.la));
      end else begin
        exp_rd_ops[so.la]--;
      end
    end else begin
      wr_ops_issued++;
      if (strb == '0) fail($sformatf("write of line %h with no strobe", so.la));
      foreach (live_writes[i]) begin
        Burst b = live_writes[i];
        foreach (b.ops[j]) begin
          WOp op = b.ops[j];
          bit same = !op.seen && op.la == so.la && op.strb == strb;
          for (int l = 0; same && l < LSTRB_W; l++) begin
            if (strb[l] && data[8*l+:8] != op.data[8*l+:8]) same = 0;
          end
          if (same && so.owner == null) begin
            so.owner = b;
            so.op = op;
          end
        end
      end
      if (so.owner == null) begin
        fail($sformatf("write of line %h matches no expected line operation", so.la));
      end else begin
        so.op.seen = 1'b1;
        so.owner.ops_seen++;
        // Every earlier write of the ID has completed all of its operations
        foreach (wr_order[so.owner.id][i]) begin
          Burst p = wr_order[so.owner.id][i];
          if (p == so.owner) break;
          if (p.ops_done != p.ops.size()) begin
            fail($sformatf("write %0d of ID %0d sent before write %0d completed",
                           so.owner.num, so.owner.id, p.num));
          end
        end
      end
    end
    slice_pending[k].push_back(so);
  endfunction

  // Completion beat taken by the bridge
  function automatic void slice_cpl_taken(int k);
    SliceOp so = slice_sending[k];
    bit finished = so.write || slice_beat[k] == 1;
    if (finished) begin
      tag_in_flight[so.tag] = 1'b0;
      in_flight--;
      if (so.write && so.op != null) begin
        so.op.done = 1'b1;
        so.owner.ops_done++;
      end
      slice_sending[k] = null;
    end else begin
      slice_beat[k] = 1;
      beat_wait[k] = chance(gap_cpl) ? range(1, 12) : 0;
    end
  endfunction

  // Next completion beat of a slice model, chosen at random among those due
  task automatic slice_drive(int k);
    SliceOp so;
    if (slice_sending[k] == null) begin
      int due[$];
      foreach (slice_pending[k][i]) if (slice_pending[k][i].due <= cycle) due.push_back(i);
      if (due.size() == 0 || chance(gap_cpl)) begin
        io_cpl_valid[k] <= 1'b0;
        return;
      end
      begin
        int pick = due[range(0, due.size() - 1)];
        slice_sending[k] = slice_pending[k][pick];
        slice_pending[k].delete(pick);
        slice_beat[k] = 0;
      end
    end
    so = slice_sending[k];
    // Gaps between the two beats of a read as well
    if (beat_wait[k] > 0) begin
      beat_wait[k]--;
      io_cpl_valid[k] <= 1'b0;
      return;
    end
    io_cpl_valid[k] <= 1'b1;
    io_cpl_tag[k*TAG_W+:TAG_W] <= TAG_W'(so.tag);
    io_cpl_write[k] <= so.write;
    io_cpl_beat[k] <= so.write ? 1'b0 : 1'(slice_beat[k]);
    io_cpl_data[k*DATA_W+:DATA_W] <= so.write ? '0 : line_half(so.la, slice_beat[k]);
    io_cpl_poison[k] <= so.write ? 1'b0 : half_poison(so.la, slice_beat[k]);
  endtask

  // ==========================================================================
  // Checks at s_axi
  // ==========================================================================
  function automatic void check_b();
    Burst b;
    int id = int'(s_axi_bid);
    if (wr_order[id].size() == 0) begin
      fail($sformatf("BRESP for ID %0d with no write outstanding", id));
      return;
    end
    b = wr_order[id][0];
    if (b.beats_out <= b.len) fail($sformatf("BRESP for write %0d before its last beat", b.num));
    if (s_axi_bresp != (b.err ? SLVERR : OKAY)) begin
      fail($sformatf("BRESP %0d for write %0d, expected %0d", s_axi_bresp, b.num, b.err ? 2 : 0));
    end
    if (b.ops_seen != b.ops.size() || b.ops_done != b.ops.size()) begin
      fail($sformatf("BRESP for write %0d with %0d of %0d line operations complete", b.num,
                     b.ops_done, b.ops.size()));
    end
    wr_order[id].pop_front();
    foreach (live_writes[i]) begin
      if (live_writes[i] == b) begin
        live_writes.delete(i);
        break;
      end
    end
    bursts_closed++;
  endfunction

  function automatic void check_r();
    int id = int'(s_axi_rid);
    Burst b;
    longint unsigned a;
    int lo, hi, half;
    if (r_open != null && r_open.id != id) begin
      fail($sformatf("R beat of ID %0d inside burst %0d of ID %0d", id, r_open.num, r_open.id));
    end
    if (r_open == null) begin
      if (rd_order[id].size() == 0) begin
        fail($sformatf("R beat for ID %0d with no read outstanding", id));
        return;
      end
      r_open = rd_order[id].pop_front();
      r_open_beat = 0;
    end
    b = r_open;
    if (s_axi_rlast != (r_open_beat == b.len)) begin
      fail($sformatf("RLAST %0d on beat %0d of read %0d (len %0d)", s_axi_rlast, r_open_beat, b.num,
                     b.len));
    end
    if (b.err) begin
      if (s_axi_rresp != SLVERR) fail($sformatf("RRESP %0d on read %0d, expected SLVERR", s_axi_rresp, b.num));
    end else begin
      a = beat_addr(b.addr, b.size, b.len, b.burst, r_open_beat);
      half = int'((a >> 5) & 1);
      beat_lanes(b.addr, b.size, r_open_beat, a, lo, hi);
      for (int l = lo; l <= hi; l++) begin
        if (s_axi_rdata[8*l+:8] != line_half(a >> 6, half)[8*l+:8]) begin
          fail($sformatf("read %0d beat %0d byte lane %0d wrong (line %h)", b.num, r_open_beat, l,
                         a >> 6));
          break;
        end
      end
      if (s_axi_rresp != (half_poison(a >> 6, half) ? SLVERR : OKAY)) begin
        fail($sformatf("RRESP %0d on read %0d beat %0d of line %h half %0d", s_axi_rresp, b.num,
                       r_open_beat, a >> 6, half));
      end
    end
    r_open_beat++;
    if (r_open_beat > b.len) begin
      r_open = null;
      bursts_closed++;
    end
  endfunction

  // Read line operations a burst should send
  function automatic void expect_reads(Burst b);
    longint unsigned prev = '1;
    if (b.err) return;
    for (int n = 0; n <= b.len; n++) begin
      longint unsigned la = beat_addr(b.addr, b.size, b.len, b.burst, n) >> 6;
      if (n == 0 || la != prev) begin
        if (!exp_rd_ops.exists(la)) exp_rd_ops[la] = 0;
        exp_rd_ops[la]++;
      end
      prev = la;
    end
  endfunction

  // ==========================================================================
  // Master drive
  // ==========================================================================
  task automatic drive_aw();
    Burst b;
    if (aw_holding || aw_queue.size() == 0 || chance(bp_aw)) return;
    b = aw_queue[0];
    s_axi_awvalid <= 1'b1;
    s_axi_awid    <= ID_W'(b.id);
    s_axi_awaddr  <= b.addr;
    s_axi_awlen   <= 8'(b.len);
    s_axi_awsize  <= 3'(b.size);
    s_axi_awburst <= 2'(b.burst);
    s_axi_awlock  <= chance(10);
    aw_holding = 1'b1;
  endtask

  task automatic drive_w();
    Burst b;
    if (w_holding || w_queue.size() == 0 || chance(bp_w)) return;
    b = w_queue[0];
    s_axi_wvalid <= 1'b1;
    s_axi_wdata  <= b.wdata[w_beat];
    s_axi_wstrb  <= b.wstrb[w_beat];
    s_axi_wlast  <= (w_beat == b.len);
    w_holding = 1'b1;
  endtask

  task automatic drive_ar();
    Burst b;
    if (ar_holding || ar_queue.size() == 0 || chance(bp_ar)) return;
    b = ar_queue[0];
    s_axi_arvalid <= 1'b1;
    s_axi_arid    <= ID_W'(b.id);
    s_axi_araddr  <= b.addr;
    s_axi_arlen   <= 8'(b.len);
    s_axi_arsize  <= 3'(b.size);
    s_axi_arburst <= 2'(b.burst);
    s_axi_arlock  <= chance(10);
    ar_holding = 1'b1;
  endtask

  task automatic idle_inputs();
    s_axi_awvalid <= 1'b0;
    s_axi_wvalid  <= 1'b0;
    s_axi_arvalid <= 1'b0;
    s_axi_bready  <= 1'b0;
    s_axi_rready  <= 1'b0;
    io_req_ready  <= '0;
    io_cpl_valid  <= '0;
    aw_holding = 1'b0;
    w_holding = 1'b0;
    ar_holding = 1'b0;
  endtask

  // ==========================================================================
  // Cycle
  // ==========================================================================
  int reset_at[$];
  int reset_left;
  int init_left;
  bit done;

  always @(posedge clk) begin
    cycle++;
    if (reset_at.size() != 0 && cycle == reset_at[0]) begin
      void'(reset_at.pop_front());
      rst_n <= 1'b0;
      init_done_all <= 1'b0;
      reset_left = 3;
      idle_inputs();
      clear_state();
    end else if (!rst_n) begin
      idle_inputs();
      if (reset_left > 0) reset_left--;
      if (reset_left == 0) begin
        // An access is offered in the first cycle out of reset
        rst_n <= 1'b1;
        init_left = init_wait;
        init_done_all <= (init_wait == 0);
        make_traffic(n_bursts);
        drive_first();
      end
    end else begin
      step();
    end
  end

  // Offer the head bursts with no gap
  task automatic drive_first();
    int keep_aw = bp_aw;
    int keep_ar = bp_ar;
    bp_aw = 0;
    bp_ar = 0;
    drive_aw();
    drive_ar();
    bp_aw = keep_aw;
    bp_ar = keep_ar;
  endtask

  task automatic step();
    // Initialization gate
    if (init_left > 0) begin
      init_left--;
      if (s_axi_awready || s_axi_arready || s_axi_wready) fail("s_axi ready before initialization");
      if (init_left == 0) init_done_all <= 1'b1;
    end

    // Address and data handshakes
    if (s_axi_awvalid && s_axi_awready) begin
      Burst b = aw_queue.pop_front();
      wr_order[b.id].push_back(b);
      live_writes.push_back(b);
      s_axi_awvalid <= 1'b0;
      aw_holding = 1'b0;
    end
    if (s_axi_wvalid && s_axi_wready) begin
      Burst b = w_queue[0];
      b.beats_out++;
      w_beat++;
      if (w_beat > b.len) begin
        void'(w_queue.pop_front());
        w_beat = 0;
      end
      s_axi_wvalid <= 1'b0;
      w_holding = 1'b0;
    end
    if (s_axi_arvalid && s_axi_arready) begin
      Burst b = ar_queue.pop_front();
      rd_order[b.id].push_back(b);
      expect_reads(b);
      s_axi_arvalid <= 1'b0;
      ar_holding = 1'b0;
    end
    if (s_axi_bvalid && s_axi_bready) check_b();
    if (s_axi_rvalid && s_axi_rready) check_r();

    // Slice models
    for (int k = 0; k < SLICES; k++) begin
      if (io_req_valid[k] && io_req_ready[k]) slice_accept(k);
      if (io_cpl_valid[k] && io_cpl_ready[k]) slice_cpl_taken(k);
    end
    for (int k = 0; k < SLICES; k++) begin
      io_req_ready[k] <= !chance(bp_req);
      if (!(io_cpl_valid[k] && !io_cpl_ready[k])) slice_drive(k);
    end

    // Master
    drive_aw();
    drive_w();
    drive_ar();
    s_axi_bready <= !chance(bp_b);
    s_axi_rready <= !chance(bp_r);
  endtask

  // ==========================================================================
  // Tests
  // ==========================================================================
  function automatic void set_knobs();
    n_bursts   = 300;
    write_pct  = 50;
    ids        = 4;
    fixed_pct  = 0;
    wrap_pct   = 15;
    narrow_pct = 25;
    long_pct   = 5;
    sparse_pct = 20;
    stray_pct  = 0;
    pages      = 4;
    bp_aw      = 20;
    bp_w       = 20;
    bp_b       = 20;
    bp_ar      = 20;
    bp_r       = 20;
    bp_req     = 20;
    gap_cpl    = 20;
    delay_min  = 1;
    delay_max  = 40;
    poison_pct = 10;
    init_wait  = 0;
    limit      = 200000;
    rate_mode  = 0;
    min_in_flight = 0;
    case (test_name)
      "io_basic": begin
        n_bursts = 60;
        wrap_pct = 0;
        narrow_pct = 0;
        long_pct = 0;
        sparse_pct = 0;
        bp_aw = 0; bp_w = 0; bp_b = 0; bp_ar = 0; bp_r = 0; bp_req = 0; gap_cpl = 0;
        delay_max = 4;
        poison_pct = 0;
      end
      "io_wrap_narrow": begin
        stray_pct = 20;
        wrap_pct = 60;
        narrow_pct = 70;
        sparse_pct = 40;
      end
      "io_long": begin
        n_bursts = 60;
        long_pct = 60;
        narrow_pct = 40;
      end
      "io_order": begin
        write_pct = 85;
        ids = 2;
        pages = 1;
        delay_max = 120;
        n_bursts = 200;
      end
      "io_backpressure": begin
        bp_aw = 60; bp_w = 60; bp_b = 70; bp_ar = 60; bp_r = 70; bp_req = 70; gap_cpl = 60;
      end
      "io_fixed": begin
        fixed_pct = 25;
      end
      "io_reset": begin
        resets = 2;
        fixed_pct = 5;
      end
      "io_init": begin
        init_wait = 40;
        n_bursts = 80;
      end
      "io_tags": begin
        n_bursts = 150;
        long_pct = 40;
        delay_min = 150;
        delay_max = 400;
        bp_aw = 0; bp_w = 0; bp_b = 0; bp_ar = 0; bp_r = 0; bp_req = 0; gap_cpl = 0;
        min_in_flight = 60;
      end
      "io_rate": begin
        n_bursts = 400;
        write_pct = 0;
        rate_mode = 1;
        bp_aw = 0; bp_w = 0; bp_b = 0; bp_ar = 0; bp_r = 0; bp_req = 0; gap_cpl = 0;
        delay_min = 10;
        delay_max = 10;
      end
      "io_random": begin
        fixed_pct = 5;
        ids = 8;
        n_bursts = 500;
      end
      default: begin
        $display("FAIL %s seed=%0d (unknown test)", test_name, seed);
        $finish;
      end
    endcase
    void'($value$plusargs("bursts=%d", n_bursts));
  endfunction

  function automatic bit quiet();
    int pending = 0;
    foreach (exp_rd_ops[la]) pending += exp_rd_ops[la];
    for (int i = 0; i < 256; i++) pending += wr_order[i].size() + rd_order[i].size();
    return aw_queue.size() == 0 && w_queue.size() == 0 && ar_queue.size() == 0 &&
           pending == 0 && r_open == null && in_flight == 0;
  endfunction

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "io_random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng_state = mix(longint'(seed) + 64'h9e3779b97f4a7c15);
    salt = mix(longint'(seed) ^ 64'h1234);
    resets = 0;
    set_knobs();
    for (int p = 0; p < 8; p++) begin
      page_base[p] = (longint'(rnd()) << 12) & 48'hFFFF_FFFF_F000;
    end

    errors = 0;
    cycle = 0;
    first_op = -1;
    last_op = 0;
    rst_n = 1'b0;
    init_done_all = 1'b0;
    s_axi_awvalid = 1'b0;
    s_axi_wvalid = 1'b0;
    s_axi_arvalid = 1'b0;
    s_axi_bready = 1'b0;
    s_axi_rready = 1'b0;
    s_axi_awlock = 1'b0;
    s_axi_arlock = 1'b0;
    io_req_ready = '0;
    io_cpl_valid = '0;
    io_cpl_tag = '0;
    io_cpl_write = '0;
    io_cpl_beat = '0;
    io_cpl_data = '0;
    io_cpl_poison = '0;
    reset_left = 4;
    clear_state();

    // Resets in the middle of traffic
    for (int r = 0; r < resets; r++) reset_at.push_back(400 + r * 900 + range(0, 300));

    wait (rst_n === 1'b1);
    while (cycle < limit) begin
      @(posedge clk);
      if (rst_n && reset_at.size() == 0 && init_left == 0 && quiet()) break;
    end
    repeat (20) @(posedge clk);

    if (!quiet()) fail("traffic did not drain before the cycle limit");
    if (s_axi_bvalid || s_axi_rvalid) fail("response offered with nothing outstanding");
    $display("closed %0d bursts, %0d line operations (%0d read, %0d write), %0d in flight at most, %0d cycles",
             bursts_closed, ops_issued, rd_ops_issued, wr_ops_issued, max_in_flight, cycle);
    if (bursts_closed == 0) fail("no burst completed");
    if (max_in_flight < min_in_flight) begin
      fail($sformatf("at most %0d line operations in flight, expected %0d", max_in_flight, min_in_flight));
    end
    if (rate_mode) begin
      real rate;
      rate = real'(ops_issued) / real'(last_op - first_op + 1);
      $display("line operations per cycle %0.3f", rate);
      if (rate < 0.9) fail("read line operations issued at under 0.9 per cycle");
    end
    if (errors == 0) $display("PASS %s seed=%0d", test_name, seed);
    else $display("FAIL %s seed=%0d (%0d errors)", test_name, seed, errors);
    $finish;
  end

endmodule
