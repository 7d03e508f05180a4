// ============================================================================
// tb_dma.cpp
// AXI4 I/O master on the s_axi port
// ============================================================================
#include "Vcvh_top.h"
#include "tb_io.h"
#include "tb_ports.h"

Dma dma;

void Dma::attach() {
  if (attached_) return;
  attached_ = true;
  env->io_drive.push_back([this](Vcvh_top* top) { drive(top); });
  env->io_sample.push_back([this](Vcvh_top* top) { sample(top); });
}

bool Dma::idle() const {
  for (const DmaBurst& burst : bursts)
    if (!burst.done) return false;
  return true;
}

// ----------------------------------------------------------------------------
// Bursts
// ----------------------------------------------------------------------------
int Dma::add(const DmaBurst& burst) {
  attach();
  DmaBurst entry = burst;
  entry.tag      = static_cast<int>(bursts.size());
  bursts.push_back(entry);
  (entry.write ? aw_queue_ : ar_queue_).push_back(entry.tag);
  if (!last_handshake_) last_handshake_ = env->cycle;
  return entry.tag;
}

int Dma::write(int id, uint64_t addr, int len, int size, int burst, bool narrow, bool lock) {
  DmaBurst entry;
  entry.write  = true;
  entry.id     = id;
  entry.addr   = addr;
  entry.len    = len;
  entry.size   = size;
  entry.burst  = burst;
  entry.lock   = lock;
  entry.expect = served(entry) ? 0 : 2;
  for (int beat = 0; beat <= len; beat++) {
    uint64_t beat_addr;
    int      lower, upper;
    beat_lanes(entry, beat, beat_addr, lower, upper);
    std::array<uint8_t, 32> bytes{};
    uint32_t strobes = 0;
    for (int lane = 0; lane < 32; lane++) bytes[lane] = static_cast<uint8_t>(env->random.next());
    for (int lane = lower; lane <= upper; lane++)
      if (!narrow || env->random.chance(0.6)) strobes |= 1u << lane;
    entry.data.push_back(bytes);
    entry.strb.push_back(strobes);
  }
  return add(entry);
}

int Dma::read(int id, uint64_t addr, int len, int size, int burst, bool lock) {
  DmaBurst entry;
  entry.id     = id;
  entry.addr   = addr;
  entry.len    = len;
  entry.size   = size;
  entry.burst  = burst;
  entry.lock   = lock;
  entry.expect = served(entry) ? 0 : 2;
  return add(entry);
}

// Address and byte lanes of one beat, as AXI4 defines them
void Dma::beat_lanes(const DmaBurst& burst, int beat, uint64_t& addr, int& lower, int& upper) {
  uint64_t bytes   = 1ull << burst.size;
  uint64_t total   = bytes * static_cast<uint64_t>(burst.len + 1);
  uint64_t aligned = burst.addr / bytes * bytes;
  if (burst.burst == kBurstFixed || beat == 0) {
    addr = burst.addr;
  } else if (burst.burst == kBurstIncr) {
    addr = aligned + static_cast<uint64_t>(beat) * bytes;
  } else {
    uint64_t boundary = burst.addr / total * total;
    addr              = aligned + static_cast<uint64_t>(beat) * bytes;
    if (addr >= boundary + total) addr -= total;
  }
  lower = static_cast<int>(addr % 32);
  upper = static_cast<int>((addr / bytes * bytes) % 32 + bytes - 1);
}

// FIXED, reserved and oversized bursts and bad WRAP lengths access nothing
bool Dma::served(const DmaBurst& burst) {
  bool wrap_ok = burst.len == 1 || burst.len == 3 || burst.len == 7 || burst.len == 15;
  if (burst.burst == kBurstFixed || burst.burst == 3 || burst.size > 5) return false;
  return burst.burst != kBurstWrap || wrap_ok;
}

std::map<uint64_t, Reference::IoBytes> Dma::lines_of(const DmaBurst& burst) const {
  std::map<uint64_t, Reference::IoBytes> lines;
  if (!served(burst)) return lines;
  for (int beat = 0; beat <= burst.len; beat++) {
    uint64_t addr;
    int      lower, upper;
    beat_lanes(burst, beat, addr, lower, upper);
    for (int lane = lower; lane <= upper; lane++) {
      if (!(burst.strb[beat] >> lane & 1)) continue;
      uint64_t byte_addr           = addr / 32 * 32 + static_cast<uint64_t>(lane);
      Reference::IoBytes& write    = lines[byte_addr >> 6];
      write.bytes[byte_addr & 63]  = burst.data[beat][lane];
      write.mask |= 1ull << (byte_addr & 63);
    }
  }
  return lines;
}

// Line operations of a write as the bridge makes them, one per run of beats in a line
std::vector<std::pair<uint64_t, Reference::IoBytes>> Dma::line_ops(const DmaBurst& burst) const {
  std::vector<std::pair<uint64_t, Reference::IoBytes>> ops;
  if (!served(burst)) return ops;
  Reference::IoBytes write;
  for (int beat = 0; beat <= burst.len; beat++) {
    uint64_t addr, next = 0;
    int      lower, upper;
    beat_lanes(burst, beat, addr, lower, upper);
    for (int lane = lower; lane <= upper; lane++) {
      if (!(burst.strb[beat] >> lane & 1)) continue;
      uint64_t byte_addr         = addr / 32 * 32 + static_cast<uint64_t>(lane);
      write.bytes[byte_addr & 63] = burst.data[beat][lane];
      write.mask |= 1ull << (byte_addr & 63);
    }
    if (beat < burst.len) beat_lanes(burst, beat + 1, next, lower, upper);
    if (beat < burst.len && next >> 6 == addr >> 6) continue;
    if (write.mask) ops.push_back({addr >> 6, write});
    write = Reference::IoBytes{};
  }
  return ops;
}

// Lines a burst may have served: every line a read beat reaches, every line a write strobe reaches
std::set<uint64_t> Dma::lines_touched(const DmaBurst& burst) const {
  std::set<uint64_t> lines;
  if (burst.write) {
    for (const auto& entry : lines_of(burst)) lines.insert(entry.first);
    return lines;
  }
  if (!served(burst)) return lines;
  for (int beat = 0; beat <= burst.len; beat++) {
    uint64_t addr;
    int      lower, upper;
    beat_lanes(burst, beat, addr, lower, upper);
    lines.insert(addr >> 6);
  }
  return lines;
}

// A read may return any contents its lines held between AR and the R beat
void Dma::record_versions() {
  for (int tag : open_reads_) {
    for (auto& [line, versions] : bursts[tag].seen) {
      const Reference::Shadow& now = env->reference.shadow_of(line);
      if (versions.empty() || versions.back().data != now.data || versions.back().poison != now.poison || versions.back().beats != now.beats)
        versions.push_back(now);
    }
  }
}

bool Dma::ready_to_issue(const DmaBurst& burst) const {
  if (burst.not_before > env->cycle) return false;
  return burst.after < 0 || bursts[burst.after].done;
}

// ----------------------------------------------------------------------------
// Drive
// ----------------------------------------------------------------------------
void Dma::drive(Vcvh_top* top) {
  if (env->in_reset) {
    top->s_axi_awvalid = 0;
    top->s_axi_wvalid  = 0;
    top->s_axi_arvalid = 0;
    top->s_axi_bready  = 0;
    top->s_axi_rready  = 0;
    return;
  }

  // Address channels hold a burst until it is taken
  if (aw_current_ < 0 && !aw_queue_.empty() && ready_to_issue(bursts[aw_queue_.front()])) aw_current_ = aw_queue_.front();
  top->s_axi_awvalid = aw_current_ >= 0;
  if (aw_current_ >= 0) {
    const DmaBurst& burst = bursts[aw_current_];
    top->s_axi_awid    = burst.id;
    top->s_axi_awaddr  = burst.addr;
    top->s_axi_awlen   = burst.len;
    top->s_axi_awsize  = burst.size;
    top->s_axi_awburst = burst.burst;
    top->s_axi_awlock  = burst.lock;
    top->s_axi_awcache = static_cast<uint8_t>(env->random.range(0, 15));
    top->s_axi_awprot  = static_cast<uint8_t>(env->random.range(0, 7));
  }
  if (ar_current_ < 0 && !ar_queue_.empty() && ready_to_issue(bursts[ar_queue_.front()])) ar_current_ = ar_queue_.front();
  top->s_axi_arvalid = ar_current_ >= 0;
  if (ar_current_ >= 0) {
    const DmaBurst& burst = bursts[ar_current_];
    top->s_axi_arid    = burst.id;
    top->s_axi_araddr  = burst.addr;
    top->s_axi_arlen   = burst.len;
    top->s_axi_arsize  = burst.size;
    top->s_axi_arburst = burst.burst;
    top->s_axi_arlock  = burst.lock;
    top->s_axi_arcache = static_cast<uint8_t>(env->random.range(0, 15));
    top->s_axi_arprot  = static_cast<uint8_t>(env->random.range(0, 7));
  }

  // Write data follows the order of accepted write addresses
  top->s_axi_wvalid = !w_queue_.empty();
  if (!w_queue_.empty()) {
    const DmaBurst& burst = bursts[w_queue_.front()];
    for (int word = 0; word < 8; word++) {
      uint32_t value = 0;
      for (int byte = 0; byte < 4; byte++) value |= static_cast<uint32_t>(burst.data[w_beat_][word * 4 + byte]) << (8 * byte);
      top->s_axi_wdata[word] = value;
    }
    top->s_axi_wstrb = burst.strb[w_beat_];
    top->s_axi_wlast = w_beat_ == burst.len;
  }
  b_ready_          = env->random.chance(ready);
  r_ready_          = env->random.chance(ready);
  top->s_axi_bready = b_ready_;
  top->s_axi_rready = r_ready_;
}

// ----------------------------------------------------------------------------
// Handshakes
// ----------------------------------------------------------------------------
void Dma::sample(Vcvh_top* top) {
  bool busy = !idle();
  record_versions();
  if (aw_current_ >= 0 && top->s_axi_awready) {
    DmaBurst& burst = bursts[aw_current_];
    burst.issued    = true;
    burst.issued_at = env->cycle;
    for (uint64_t line : lines_touched(burst)) env->reference.io_open(line);
    for (const auto& [line, write] : line_ops(burst)) env->reference.io_write_begin(burst.tag, line, write);
    aw_queue_.pop_front();
    w_queue_.push_back(aw_current_);
    b_wait_[burst.id].push_back(aw_current_);
    aw_current_     = -1;
    last_handshake_ = env->cycle;
  }
  if (ar_current_ >= 0 && top->s_axi_arready) {
    DmaBurst& burst = bursts[ar_current_];
    burst.issued    = true;
    burst.issued_at = env->cycle;
    for (uint64_t line : lines_touched(burst)) {
      env->reference.io_open(line);
      burst.seen[line].push_back(env->reference.shadow_of(line));
    }
    open_reads_.insert(burst.tag);
    ar_queue_.pop_front();
    r_wait_[burst.id].push_back(ar_current_);
    ar_current_     = -1;
    last_handshake_ = env->cycle;
  }
  if (!w_queue_.empty() && top->s_axi_wready) {
    if (++w_beat_ > bursts[w_queue_.front()].len) {
      w_beat_ = 0;
      w_queue_.pop_front();
    }
    last_handshake_ = env->cycle;
  }

  // Write responses in order per ID
  if (top->s_axi_bvalid && b_ready_) {
    int   id    = top->s_axi_bid;
    auto& queue = b_wait_[id];
    if (queue.empty()) {
      env->fail("s_axi: BRESP for ID %d with no write outstanding", id);
    } else {
      DmaBurst& burst = bursts[queue.front()];
      queue.pop_front();
      int resp = top->s_axi_bresp;
      if (resp != burst.expect)
        env->fail("s_axi: BRESP %d for the write to %012llx ID %d (burst %d len %d size %d), expected %d", resp,
                  (unsigned long long)burst.addr, id, burst.burst, burst.len, burst.size, burst.expect);
      for (int pending : w_queue_)
        if (pending == burst.tag) env->fail("s_axi: BRESP for ID %d before its last write beat", id);
      env->reference.io_write_end(burst.tag);
      for (uint64_t line : lines_touched(burst)) env->reference.io_close(line);
      burst.done    = true;
      burst.done_at = env->cycle;
      completed++;
    }
    last_handshake_ = env->cycle;
  }

  // Read data in order per ID, never interleaved between bursts
  if (top->s_axi_rvalid && r_ready_) {
    int   id    = top->s_axi_rid;
    auto& queue = r_wait_[id];
    if (r_current_ >= 0 && bursts[r_current_].id != id) {
      env->fail("s_axi: read beat of ID %d inside the burst of ID %d", id, bursts[r_current_].id);
    } else if (queue.empty()) {
      env->fail("s_axi: read beat for ID %d with no read outstanding", id);
    } else {
      DmaBurst& burst = bursts[queue.front()];
      r_current_      = burst.tag;
      int beat        = burst.beats++;
      int resp        = top->s_axi_rresp;
      bool last       = top->s_axi_rlast;
      std::array<uint8_t, 32> bytes{};
      for (int word = 0; word < 8; word++)
        for (int byte = 0; byte < 4; byte++) bytes[word * 4 + byte] = static_cast<uint8_t>(top->s_axi_rdata[word] >> (8 * byte));
      burst.read_data.push_back(bytes);
      burst.read_resp.push_back(resp);
      if (last != (beat == burst.len))
        env->fail("s_axi: RLAST %d on beat %d of a %d-beat read of %012llx", last, beat, burst.len + 1, (unsigned long long)burst.addr);
      if (!served(burst)) {
        if (resp != 2) env->fail("s_axi: RRESP %d on a read that accesses nothing, expected SLVERR", resp);
      } else {
        uint64_t addr;
        int      lower, upper;
        beat_lanes(burst, beat, addr, lower, upper);
        uint32_t mask = 0;
        for (int lane = lower; lane <= upper; lane++) mask |= 1u << lane;
        std::string why;
        if (resp == 1) env->fail("s_axi: EXOKAY on a read of %012llx", (unsigned long long)addr);
        int  half = static_cast<int>((addr >> 5) & 1);
        bool good = resp != 3 && env->reference.io_read_check(addr >> 6, half, bytes.data(), mask, resp == 2, why);
        for (const Reference::Shadow& version : burst.seen[addr >> 6]) {
          if (good || resp == 3 || !Reference::beat_matches(version, half, bytes.data(), mask, resp == 2)) continue;
          good = true;
          env->cover("I/O read of contents replaced before its data returned");
        }
        if (!good)
          env->fail("s_axi: read of %012llx beat %d (ID %d): %s", (unsigned long long)addr, beat, id, resp == 3 ? "DECERR" : why.c_str());
        else if (resp == 2)
          env->cover("I/O read of a poisoned beat answered SLVERR");
      }
      if (last || beat >= burst.len) {
        for (uint64_t line : lines_touched(burst)) env->reference.io_close(line);
        open_reads_.erase(burst.tag);
        burst.seen.clear();
        queue.pop_front();
        r_current_    = -1;
        burst.done    = true;
        burst.done_at = env->cycle;
        completed++;
      }
    }
    last_handshake_ = env->cycle;
  }

  if (last_handshake_ == env->cycle) env->progress = env->cycle;
  if (busy && env->cycle > last_handshake_ + stall_limit) {
    const char* what = aw_current_ >= 0 ? "write address" : (ar_current_ >= 0 ? "read address" : (!w_queue_.empty() ? "write data" : "response"));
    env->fail("s_axi: no transfer for %llu cycles with a %s waiting", (unsigned long long)stall_limit, what);
    last_handshake_ = env->cycle;
  }
}
